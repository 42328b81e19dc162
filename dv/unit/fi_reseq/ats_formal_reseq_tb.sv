// Random run of the resequencer proof harness

module ats_formal_reseq_tb;

  localparam int CYCLES = 4000;

  logic        clk = 1'b0;
  logic        send_valid;
  logic        send_flow;
  logic        send_plane;
  logic        send_discard;
  logic        deliver_valid;
  logic        deliver_plane;
  logic        deliver_lose;
  logic [10:0] deliver_cell;
  logic        status_valid;
  logic        status_flow;
  logic        release_ready;
  logic        loss_ready;

  always #5 clk = !clk;

  // The harness holds its own reset for the first cycle and asserts every
  // property of the proof on each clock
  ats_formal_reseq u_harness (
      .clk          (clk),
      .send_valid   (send_valid),
      .send_flow    (send_flow),
      .send_plane   (send_plane),
      .send_discard (send_discard),
      .deliver_valid(deliver_valid),
      .deliver_plane(deliver_plane),
      .deliver_lose (deliver_lose),
      .deliver_cell (deliver_cell),
      .status_valid (status_valid),
      .status_flow  (status_flow),
      .release_ready(release_ready),
      .loss_ready   (loss_ready)
  );

  int seed;
  int cycle = 0;
  int pops = 0;
  int skips = 0;
  int taken = 0;
  int longest_wait = 0;
  int errors = 0;

  // Drive the choices of the proof at random, between clock edges
  always @(negedge clk) begin
    send_valid    <= $urandom_range(1) == 1;
    send_flow     <= $urandom_range(1) == 1;
    send_plane    <= $urandom_range(1) == 1;
    send_discard  <= $urandom_range(15) == 0;
    deliver_valid <= $urandom_range(1) == 1;
    deliver_plane <= $urandom_range(1) == 1;
    deliver_lose  <= $urandom_range(7) == 0;
    deliver_cell  <= 11'($urandom_range(9));
    status_valid  <= $urandom_range(1) == 1;
    status_flow   <= $urandom_range(1) == 1;
    release_ready <= $urandom_range(3) != 0;
    loss_ready    <= $urandom_range(3) != 0;
  end

  // Count what the engine did and the longest wait of a flow
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_n) begin
      if (u_harness.pop_now) pops++;
      if (u_harness.skip_now) skips++;
      if (u_harness.port_take) taken++;
      for (int flow = 0; flow < 2; flow++) begin
        if (int'(u_harness.wait_q[flow]) > longest_wait) begin
          longest_wait = int'(u_harness.wait_q[flow]);
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("reseq proof harness, random run, seed %0d, bound %0d cycles", seed,
             u_harness.BOUND);
    repeat (CYCLES) begin
      @(posedge clk);
      if (cycle % 1000 == 999) begin
        $display("[%0d] %0d released, %0d declared lost, %0d taken at the port", cycle, pops,
                 skips, taken);
      end
    end
    $display("[%0d] longest wait %0d of %0d cycles", cycle, longest_wait, u_harness.BOUND);
    if (pops < 100) begin
      errors++;
      $error("only %0d releases", pops);
    end
    if (skips < 50) begin
      errors++;
      $error("only %0d losses declared", skips);
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
