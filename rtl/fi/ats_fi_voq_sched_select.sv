// Scheduler VOQ selection

module ats_fi_voq_sched_select
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_UNICAST = NUM_FI * NUM_CLASSES,
    parameter int MEMBER_WIDTH = $clog2(NUM_FI + 1),
    parameter int PICK_COPIES = 6
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Only the data slot flag and the slot phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                              frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] weight,
    input  logic   [        PLANE_ID_WIDTH:0]                   planes_up,
    input  logic   [         NUM_UNICAST-1:0]                   has_credit,
    input  logic   [              NUM_FI-1:0]                   room,
    input  logic   [         NUM_CLASSES-1:0]                   mcast_ready,
    input  logic                                                refund,
    output logic                                                pick_valid,
    output logic   [         PICK_COPIES-1:0][ CLASS_WIDTH-1:0] pick_class,
    output logic   [         PICK_COPIES-1:0][MEMBER_WIDTH-1:0] pick_member,
    output logic   [         PICK_COPIES-1:0]                   pick_mcast
);

  // Members of a class: one per destination, then its multicast queue
  localparam int MEMBERS = NUM_FI + 1;
  localparam int GROUP = 16;
  localparam int GROUPS = (MEMBERS + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;
  localparam int GROUP_WIDTH_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int TOKEN_WIDTH = PLANE_ID_WIDTH + 1;

  logic [                 NUM_CLASSES-1:0][      PADDED-1:0]      elig_q;
  logic [                 NUM_CLASSES-1:0][      PADDED-1:0]      elig1_q;
  logic [                 NUM_CLASSES-1:0][      GROUPS-1:0]      group_any1_q;
  logic [                 NUM_CLASSES-1:0][      GROUPS-1:0][3:0] group_first1_q;
  logic [                 NUM_CLASSES-1:0]                        class_any1_q;
  logic [                 NUM_CLASSES-1:0][MEMBER_WIDTH-1:0]      pointer_q;
  logic [                 NUM_CLASSES-1:0][MEMBER_WIDTH-1:0]      class_pick;
  logic [                 TOKEN_WIDTH-1:0]                        tokens_q;
  logic                                                           refill;
  logic                                                           may_pick;
  logic                                                           strict7;
  logic                                                           strict6;
  logic                                                           weighted;
  logic [        NUM_WEIGHTED_CLASSES-1:0]                        wrr_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        NUM_WEIGHTED_CLASSES-1:0]                        wrr_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(NUM_WEIGHTED_CLASSES)-1:0]                        wrr_index;
  logic                                                           wrr_valid;
  logic [                 CLASS_WIDTH-1:0]                        chosen;
  logic                                                           fire;
  logic                                                           refund_q;

  // Eligible members: credit and plane room for unicast, allowance for
  // multicast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int m = 0; m < PADDED; m++) begin
          if (m < NUM_FI) elig_q[c][m] <= has_credit[m*NUM_CLASSES+c] && room[m];
          else if (m == NUM_FI) elig_q[c][m] <= mcast_ready[c];
          else elig_q[c][m] <= 1'b0;
        end
      end
    end
  end

  // Group summaries and the first member of each group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig1_q        <= '0;
      group_any1_q   <= '0;
      group_first1_q <= '0;
      class_any1_q   <= '0;
    end else begin
      elig1_q <= elig_q;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_any1_q[c] <= (elig_q[c] != '0);
        for (int g = 0; g < GROUPS; g++) begin
          logic [GROUP-1:0] bits;
          logic [3:0] first;
          bits  = elig_q[c][g*GROUP+:GROUP];
          first = '0;
          for (int i = GROUP - 1; i >= 0; i--) if (bits[i]) first = 4'(i);
          group_any1_q[c][g]   <= (bits != '0);
          group_first1_q[c][g] <= first;
        end
      end
    end
  end

  // Round robin over the members of each class, from the member after the
  // last one served
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
    logic [GROUP_WIDTH_BITS-1:0] home;
    logic [3:0] home_low;
    logic [GROUP-1:0] home_bits;
    logic [GROUP-1:0] after;
    logic [3:0] after_first;
    logic after_any;
    logic [GROUP_WIDTH_BITS-1:0] later_group;
    logic later_any;
    logic [GROUP_WIDTH_BITS-1:0] wrap_group;

    logic [GROUP_WIDTH_BITS+3:0] pointer_wide;
    logic [(1<<GROUP_WIDTH_BITS)*GROUP-1:0] elig_padded;

    assign pointer_wide = (GROUP_WIDTH_BITS + 4)'(pointer_q[c]);
    assign home = pointer_wide[GROUP_WIDTH_BITS+3:4];
    assign home_low = pointer_wide[3:0];
    assign elig_padded = ((1 << GROUP_WIDTH_BITS) * GROUP)'(elig1_q[c]);
    assign home_bits = elig_padded[home*GROUP+:GROUP];

    always_comb begin
      for (int i = 0; i < GROUP; i++) after[i] = home_bits[i] && (4'(i) > home_low);
      after_first = '0;
      for (int i = GROUP - 1; i >= 0; i--) if (after[i]) after_first = 4'(i);
      after_any   = (after != '0);
      later_group = '0;
      later_any   = 1'b0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_any1_q[c][g] && GROUP_WIDTH_BITS'(g) > home) begin
          later_group = GROUP_WIDTH_BITS'(g);
          later_any   = 1'b1;
        end
      end
      wrap_group = '0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_any1_q[c][g]) wrap_group = GROUP_WIDTH_BITS'(g);
      end
      if (after_any) class_pick[c] = MEMBER_WIDTH'({home, after_first});
      else if (later_any)
        class_pick[c] = MEMBER_WIDTH'({later_group, group_first1_q[c][later_group]});
      else class_pick[c] = MEMBER_WIDTH'({wrap_group, group_first1_q[c][wrap_group]});
    end
  end

  // Rate limit: the healthy planes drain one cell each per eight data slots
  // Return a failed check's token a cycle later, since the check ends late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refund_q <= 1'b0;
    else refund_q <= refund;
  end

  assign refill   = frame.data_slot && (frame.data_slot_index[2:0] == 3'd0);
  assign may_pick = frame.data_slot && (refill ? (planes_up != '0) : (tokens_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      logic [TOKEN_WIDTH:0] next;
      next = refill ? {1'b0, planes_up} : {1'b0, tokens_q} + (TOKEN_WIDTH + 1)'(refund_q);
      if (next > {1'b0, planes_up}) next = {1'b0, planes_up};
      if (fire) next = next - 1'b1;
      tokens_q <= TOKEN_WIDTH'(next);
    end
  end

  // Classes 7 and 6 first, then classes 0 to 5 by weight
  assign strict7 = class_any1_q[7];
  assign strict6 = class_any1_q[6];
  assign wrr_req = class_any1_q[NUM_WEIGHTED_CLASSES-1:0];
  assign weighted = !strict7 && !strict6 && wrr_valid;
  assign fire = may_pick && (strict7 || strict6 || wrr_valid);

  ats_arb_wrr #(
      .N           (NUM_WEIGHTED_CLASSES),
      .WEIGHT_WIDTH(WEIGHT_WIDTH)
  ) u_class_wrr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (wrr_req),
      .weight   (weight),
      .advance  (fire && weighted),
      .gnt      (wrr_gnt),
      .gnt_index(wrr_index),
      .gnt_valid(wrr_valid)
  );

  assign chosen = strict7 ? CLASS_WIDTH'(7) : strict6 ? CLASS_WIDTH'(6) : CLASS_WIDTH'(wrr_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q  <= '0;
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= fire;
      if (fire) pointer_q[chosen] <= class_pick[chosen];
    end
  end

  // Register the pick once for each group of its readers. The copies are
  // kept apart in synthesis, because one register drove the credit check,
  // the multicast heads, the sequence read, the dequeue request, the buffer
  // manager's head macros and the spray's allocation, and that net alone
  // took a quarter of the period.
  for (genvar copy = 0; copy < PICK_COPIES; copy++) begin : gen_copy
    (* keep *) logic [CLASS_WIDTH-1:0] class_q;
    (* keep *) logic [MEMBER_WIDTH-1:0] member_q;
    (* keep *) logic mcast_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_q  <= '0;
        member_q <= '0;
        mcast_q  <= 1'b0;
      end else if (fire) begin
        class_q  <= chosen;
        member_q <= class_pick[chosen];
        mcast_q  <= (class_pick[chosen] == MEMBER_WIDTH'(NUM_FI));
      end
    end

    assign pick_class[copy]  = class_q;
    assign pick_member[copy] = member_q;
    assign pick_mcast[copy]  = mcast_q;
  end

endmodule
