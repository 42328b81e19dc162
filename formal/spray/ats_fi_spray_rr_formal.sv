// Round robin of one destination allocator over a constant mask

module ats_fi_spray_rr_formal #(
    parameter int N = 4,
    parameter int K = 4,
    parameter int DST_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                        clk,
    input logic [        N-1:0][K-1:0] healthy_mask,
    input logic                        alloc_valid,
    input logic [DST_WIDTH-1:0]        alloc_dst,
    input logic [DST_WIDTH-1:0]        watched_dst
);

  localparam int PLANE_WIDTH = $clog2(K);
  localparam int RUN_WIDTH = $clog2(K + 1);

  // The proof holds reset from this initial value in its first cycle

  /* verilator lint_off PROCASSINIT */

  logic                                    init_q = 1'b1;

  /* verilator lint_on PROCASSINIT */
  logic                                    rst_n;
  logic [PLANE_WIDTH-1:0]                  alloc_plane;
  logic                                    alloc_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          N-1:0][PLANE_WIDTH-1:0] next_plane;
  logic [          N-1:0]                  next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  DST_WIDTH-1:0]                  watched_q;
  logic [          K-1:0]                  watched_mask;
  logic [          K-1:0]                  watched_mask_q;
  logic [          K-1:0][          K-1:0] history_q;
  logic [  RUN_WIDTH-1:0]                  run_q;
  logic [  RUN_WIDTH-1:0]                  healthy_count;
  logic                                    watched_alloc;
  logic                                    mask_changed;
  logic [          K-1:0]                  plane_onehot;

  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  ats_fi_spray_alloc #(
      .NUM_DST   (N),
      .NUM_PLANES(K)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .healthy_mask(healthy_mask),
      .alloc_valid (alloc_valid && rst_n),
      .alloc_dst   (alloc_dst),
      .alloc_plane (alloc_plane),
      .alloc_ok    (alloc_ok),
      .next_plane  (next_plane),
      .next_valid  (next_valid)
  );

  // Take the watched destination in the reset cycle and keep it
  always_ff @(posedge clk) begin
    if (init_q) watched_q <= watched_dst;
  end

  assign watched_mask  = healthy_mask[watched_q];
  assign watched_alloc = rst_n && alloc_valid && alloc_ok && (alloc_dst == watched_q);
  assign mask_changed  = (watched_mask != watched_mask_q);
  assign plane_onehot  = K'(1) << alloc_plane;

  always_comb begin
    healthy_count = '0;
    for (int i = 0; i < K; i++) healthy_count = healthy_count + RUN_WIDTH'(watched_mask[i]);
  end

  // Record the planes given to the watched destination since its mask last
  // changed, newest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_mask_q <= '0;
      history_q      <= '0;
      run_q          <= '0;
    end else begin
      watched_mask_q <= watched_mask;
      if (watched_alloc) begin
        history_q <= {history_q[K-2:0], plane_onehot};
        if (mask_changed) run_q <= RUN_WIDTH'(1);
        else if (run_q != RUN_WIDTH'(K)) run_q <= run_q + 1'b1;
      end else if (mask_changed) begin
        run_q <= '0;
      end
    end
  end

  // Every grant is a healthy plane, and the last popcount(mask) grants under
  // one mask cover it, so each healthy plane gets exactly one of them
  always_comb begin
    logic [K-1:0] covered;
    covered = '0;
    if (rst_n) begin
      a_healthy : assert (!(alloc_valid && alloc_ok) || healthy_mask[alloc_dst][alloc_plane]);
      a_refused : assert (alloc_ok == (healthy_mask[alloc_dst] != '0));
      covered = '0;
      for (int i = 0; i < K; i++) begin
        if (RUN_WIDTH'(i) < healthy_count) covered = covered | history_q[i];
      end
      if (!mask_changed && run_q >= healthy_count) begin
        a_one_each : assert (covered == watched_mask);
      end
    end
  end

endmodule
