// Two-level round-robin arbiter

module ats_arb_rr_tree #(
    parameter int N = 64,
    parameter int GROUP = 16,
    // Grant only while the chosen request still stands, which spares the
    // user a read of the request by the winner's index
    parameter bit CHECK_HELD = 1'b0,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    input  logic                   stall,
    output logic                   gnt_valid,
    output logic [INDEX_WIDTH-1:0] gnt_index
);

  localparam int NUM_GROUPS = (N + GROUP - 1) / GROUP;
  localparam int LOCAL_WIDTH = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int ROOT_INDEX_WIDTH = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // Registered group winners
  logic [NUM_GROUPS-1:0] group_valid_q;
  logic [LOCAL_WIDTH-1:0] group_local_q[NUM_GROUPS];
  logic [INDEX_WIDTH-1:0] group_index_q[NUM_GROUPS];

  logic [NUM_GROUPS-1:0] root_gnt;
  // Read only with CHECK_HELD
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_GROUPS-1:0] group_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic root_valid;
  // The winner is taken from the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROOT_INDEX_WIDTH-1:0] root_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic root_take;

  assign root_take = advance && gnt_valid && !stall;

  // First level
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : gen_group
    localparam int BASE = group * GROUP;
    localparam int SIZE = (N - BASE < GROUP) ? N - BASE : GROUP;
    localparam int LEAF_INDEX_WIDTH = (SIZE > 1) ? $clog2(SIZE) : 1;

    logic [SIZE-1:0] leaf_req;
    // The leaf winner is taken by index
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SIZE-1:0] leaf_gnt;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LEAF_INDEX_WIDTH-1:0] leaf_index;
    logic leaf_valid;
    logic held_req;
    logic reload;

    assign leaf_req = req[BASE+:SIZE];

    // Drop a held winner whose request went away
    always_comb begin
      held_req = 1'b0;
      for (int i = 0; i < SIZE; i++) begin
        if (group_local_q[group] == LOCAL_WIDTH'(i)) held_req = leaf_req[i];
      end
    end
    assign group_held[group] = held_req;
    assign reload = !stall && (!group_valid_q[group] || (root_take && root_gnt[group]) || !held_req);

    ats_arb_rr #(
        .N(SIZE)
    ) u_leaf (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (leaf_req),
        .advance  (reload),
        .gnt      (leaf_gnt),
        .gnt_index(leaf_index),
        .gnt_valid(leaf_valid)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_q[group] <= 1'b0;
        group_local_q[group] <= '0;
        group_index_q[group] <= '0;
      end else begin
        if (reload) begin
          group_valid_q[group] <= leaf_valid;
          group_local_q[group] <= LOCAL_WIDTH'(leaf_index);
          group_index_q[group] <= INDEX_WIDTH'(BASE) + INDEX_WIDTH'(leaf_index);
        end
      end
    end
  end

  // Second level
  ats_arb_rr #(
      .N(NUM_GROUPS)
  ) u_root (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (group_valid_q),
      .advance  (root_take),
      .gnt      (root_gnt),
      .gnt_index(root_index),
      .gnt_valid(root_valid)
  );

  if (CHECK_HELD) begin : gen_check_held
    assign gnt_valid = root_valid && ((root_gnt & group_held) != '0);
  end else begin : gen_no_check
    assign gnt_valid = root_valid;
  end

  // Winner index from the granted group
  always_comb begin
    gnt_index = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (root_gnt[group]) gnt_index = gnt_index | group_index_q[group];
    end
  end

endmodule
