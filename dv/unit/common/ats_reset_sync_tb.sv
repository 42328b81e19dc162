// Reset synchronizer testbench

module ats_reset_sync_tb
  import ats_common_tb_pkg::*;
;

  localparam int MAX_CYCLES = 5000;

  logic clk;
  logic rst_n_async;
  logic rst_n_sync;
  int errors;
  int releases;
  tb_random rng;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_reset_sync u_dut (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Release between edges and count the edges until the output rises
  task automatic check_release(bit same_cycle);
    int  edges;
    time release_time;
    if (!same_cycle) @(negedge clk);
    repeat (int'(rng.range(1, 2))) #1;
    rst_n_async  = 1'b1;
    release_time = $time;
    #1;
    if (rst_n_sync !== 1'b0) fail("released without a clock edge");
    edges = 0;
    while (rst_n_sync !== 1'b1 && edges < 10) begin
      @(posedge clk);
      #1 edges++;
    end
    if (edges != 2)
      fail($sformatf("released after %0d edges, expected 2 (release at %0t)", edges, release_time));
    releases++;
  endtask

  // Assert between edges and check the output falls at once
  task automatic check_assert(int cycles);
    @(negedge clk);
    rst_n_async = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("did not assert without a clock edge");
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    releases = 0;
    rng = new(plusarg_seed(1));
    rst_n_async = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("output high at start of reset");
    repeat (2) @(posedge clk);
    $display("first release");
    check_release(1'b0);
    repeat (5) @(posedge clk);
    if (rst_n_sync !== 1'b1) fail("output fell while out of reset");

    // Pulses shorter than a clock period, and longer ones
    for (int n = 0; n < 20; n++) begin
      int cycles;
      cycles = (n % 2 == 0) ? 0 : int'(rng.range(1, 5));
      check_assert(cycles);
      check_release(cycles == 0);
      repeat (int'(rng.range(1, 6))) @(posedge clk);
      if (rst_n_sync !== 1'b1) fail("output fell while out of reset");
    end

    $display("%0d releases, %0d errors", releases, errors);
    if (errors != 0 || releases != 21) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
