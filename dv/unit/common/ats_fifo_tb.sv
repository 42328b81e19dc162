// FIFO and register slice testbench

module ats_fifo_tb;

  localparam int NUM_HARNESSES = 8;
  localparam int MAX_CYCLES = 100000;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [NUM_HARNESSES-1:0] reset_ok;
  logic [NUM_HARNESSES-1:0] done;
  int errors[NUM_HARNESSES];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Harnesses
  ats_fifo_harness #(
      .KIND(0),
      .WIDTH(8),
      .DEPTH(1),
      .SEED_OFFSET(11),
      .NAME("flop_d1")
  ) u_flop_d1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[0]),
      .done    (done[0]),
      .errors  (errors[0])
  );

  ats_fifo_harness #(
      .KIND(0),
      .WIDTH(16),
      .DEPTH(2),
      .SEED_OFFSET(12),
      .NAME("flop_d2")
  ) u_flop_d2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[1]),
      .done    (done[1]),
      .errors  (errors[1])
  );

  ats_fifo_harness #(
      .KIND(0),
      .WIDTH(16),
      .DEPTH(5),
      .SEED_OFFSET(13),
      .NAME("flop_d5")
  ) u_flop_d5 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[2]),
      .done    (done[2]),
      .errors  (errors[2])
  );

  ats_fifo_harness #(
      .KIND(0),
      .WIDTH(32),
      .DEPTH(16),
      .SEED_OFFSET(14),
      .NAME("flop_d16")
  ) u_flop_d16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[3]),
      .done    (done[3]),
      .errors  (errors[3])
  );

  ats_fifo_harness #(
      .KIND(1),
      .WIDTH(16),
      .DEPTH(2),
      .SEED_OFFSET(15),
      .NAME("ram_d2")
  ) u_ram_d2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[4]),
      .done    (done[4]),
      .errors  (errors[4])
  );

  ats_fifo_harness #(
      .KIND(1),
      .WIDTH(16),
      .DEPTH(37),
      .SEED_OFFSET(16),
      .NAME("ram_d37")
  ) u_ram_d37 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[5]),
      .done    (done[5]),
      .errors  (errors[5])
  );

  // Over 4,096 bits, so macros are used when they are enabled
  ats_fifo_harness #(
      .KIND(1),
      .WIDTH(64),
      .DEPTH(100),
      .SEED_OFFSET(17),
      .NAME("ram_d100")
  ) u_ram_d100 (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[6]),
      .done    (done[6]),
      .errors  (errors[6])
  );

  ats_fifo_harness #(
      .KIND(2),
      .WIDTH(24),
      .DEPTH(2),
      .SEED_OFFSET(18),
      .NAME("skid")
  ) u_skid (
      .clk     (clk),
      .rst_n   (rst_n),
      .reset_ok(reset_ok[7]),
      .done    (done[7]),
      .errors  (errors[7])
  );

  // Reset, then a second reset in mid-traffic off the clock edge
  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    $display("reset released");
    wait (&reset_ok);
    repeat (137) @(posedge clk);
    #3 rst_n = 1'b0;
    $display("reset asserted in mid-traffic");
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;
    $display("reset released");
  end

  // Finish
  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $fatal(1, "TEST FAILED with %0d errors", total);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
