// Plane queue bound under the buffered-demultiplexer arrival model

module ats_fi_spray_bound_formal #(
    parameter int N = 4,
    parameter int K = 2,
    parameter int DST_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                 clk,
    input logic                 arrive,
    input logic [DST_WIDTH-1:0] arrive_dst
);

  localparam int PLANE_WIDTH = $clog2(K);
  localparam int DEPTH = N - (N + K - 1) / K;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int SUM_WIDTH = $clog2(N * K + K + 1) + 1;

  // The proof holds reset from this initial value in its first cycle

  /* verilator lint_off PROCASSINIT */

  logic                                    init_q = 1'b1;

  /* verilator lint_on PROCASSINIT */
  logic                                    rst_n;
  logic [PLANE_WIDTH-1:0]                  slot_q;
  logic [          N-1:0][          K-1:0] healthy_mask;
  logic [PLANE_WIDTH-1:0]                  alloc_plane;
  logic                                    alloc_ok;
  logic [          N-1:0][PLANE_WIDTH-1:0] next_plane;
  logic [          N-1:0]                  next_valid;
  logic [          K-1:0]                  push_ready;
  logic [          K-1:0][COUNT_WIDTH-1:0] count;
  logic                                    arrival;

  // Hold reset for the first cycle only
  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Count slots, plane p drains in slots p, p + K, p + 2K and so on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= '0;
    else slot_q <= slot_q + 1'b1;
  end

  // Every plane healthy for every destination, at most one arrival per slot
  assign healthy_mask = '1;
  assign arrival = rst_n && arrive && (int'(arrive_dst) < N);

  ats_fi_spray_alloc #(
      .NUM_DST   (N),
      .NUM_PLANES(K)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .healthy_mask(healthy_mask),
      .alloc_valid (arrival),
      .alloc_dst   (arrive_dst),
      .alloc_plane (alloc_plane),
      .alloc_ok    (alloc_ok),
      .next_plane  (next_plane),
      .next_valid  (next_valid)
  );

  for (genvar plane = 0; plane < K; plane++) begin : gen_plane
    logic                   push;
    logic                   pop_slot;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                   pop_valid;
    logic                   pop_data;
    logic                   avail;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  SUM_WIDTH-1:0] behind;
    logic [  SUM_WIDTH-1:0] slack;
    logic [PLANE_WIDTH-1:0] since;

    assign push = arrival && (alloc_plane == PLANE_WIDTH'(plane));
    assign pop_slot = rst_n && (slot_q == PLANE_WIDTH'(plane));

    ats_fi_spray_queue #(
        .WIDTH(1),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push),
        .push_data (1'b0),
        .push_ready(push_ready[plane]),
        .pop_slot  (pop_slot),
        .pop_valid (pop_valid),
        .pop_data  (pop_data),
        .avail     (avail),
        .count     (count[plane])
    );

    // Arrivals still owed to this plane by the allocators, and slots since
    // its last drain
    always_comb begin
      behind = '0;
      for (int dst = 0; dst < N; dst++) begin
        behind = behind + SUM_WIDTH'(PLANE_WIDTH'(PLANE_WIDTH'(plane) - next_plane[dst]));
      end
    end
    assign since = slot_q - PLANE_WIDTH'(plane);
    assign slack = (since == '0) ? SUM_WIDTH'(K - 1) : SUM_WIDTH'(since) - 1'b1;

    // The bound, and the potential that carries it through induction
    always_comb begin
      if (rst_n) begin
        a_allocated : assert ((!arrival || alloc_ok) && next_valid == '1);
        a_no_overflow : assert (!push || push_ready[plane]);
        a_bound : assert (count[plane] <= COUNT_WIDTH'(DEPTH));
        a_potential : assert (SUM_WIDTH'(K) * SUM_WIDTH'(count[plane]) <= behind + slack);
      end
    end
  end

endmodule
