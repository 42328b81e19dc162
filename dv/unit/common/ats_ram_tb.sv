// RAM wrapper testbench

module ats_ram_tb;

  localparam int NUM_HARNESSES = 12;
  localparam int MAX_CYCLES = 50000;

  logic clk;
  logic start;
  logic [NUM_HARNESSES-1:0] done;
  int errors[NUM_HARNESSES];
  int reads[NUM_HARNESSES];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One-port configurations, one per macro
  ats_ram_harness #(
      .TWO_PORT(1'b0),
      .WIDTH(256),
      .DEPTH(512),
      .SEED_OFFSET(1),
      .NAME("1rw_256x512")
  ) u_1rw_256x512 (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0]),
      .reads (reads[0])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b0),
      .WIDTH(130),
      .DEPTH(64),
      .SEED_OFFSET(2),
      .NAME("1rw_130x64")
  ) u_1rw_130x64 (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .errors(errors[1]),
      .reads (reads[1])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b0),
      .WIDTH(39),
      .DEPTH(3000),
      .SEED_OFFSET(3),
      .NAME("1rw_39x3000")
  ) u_1rw_39x3000 (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(errors[2]),
      .reads (reads[2])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b0),
      .WIDTH(50),
      .DEPTH(300),
      .SEED_OFFSET(4),
      .NAME("1rw_50x300")
  ) u_1rw_50x300 (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(errors[3]),
      .reads (reads[3])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b0),
      .WIDTH(20),
      .DEPTH(600),
      .SEED_OFFSET(5),
      .NAME("1rw_20x600")
  ) u_1rw_20x600 (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .errors(errors[4]),
      .reads (reads[4])
  );

  // Two-port configurations, one per macro
  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .WIDTH(64),
      .DEPTH(256),
      .SEED_OFFSET(6),
      .NAME("1r1w_64x256")
  ) u_1r1w_64x256 (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .errors(errors[5]),
      .reads (reads[5])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .WIDTH(100),
      .DEPTH(64),
      .SEED_OFFSET(7),
      .NAME("1r1w_100x64")
  ) u_1r1w_100x64 (
      .clk   (clk),
      .start (start),
      .done  (done[6]),
      .errors(errors[6]),
      .reads (reads[6])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .WIDTH(200),
      .DEPTH(32),
      .SEED_OFFSET(8),
      .NAME("1r1w_200x32")
  ) u_1r1w_200x32 (
      .clk   (clk),
      .start (start),
      .done  (done[7]),
      .errors(errors[7]),
      .reads (reads[7])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .WIDTH(64),
      .DEPTH(100),
      .SEED_OFFSET(9),
      .NAME("1r1w_64x100")
  ) u_1r1w_64x100 (
      .clk   (clk),
      .start (start),
      .done  (done[8]),
      .errors(errors[8]),
      .reads (reads[8])
  );

  // Exactly 4,096 bits stays in flops on both sides
  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .WIDTH(32),
      .DEPTH(128),
      .SEED_OFFSET(10),
      .NAME("1r1w_32x128")
  ) u_1r1w_32x128 (
      .clk   (clk),
      .start (start),
      .done  (done[9]),
      .errors(errors[9]),
      .reads (reads[9])
  );

  // Reads used only in the next cycle, over two and eight rows of macros
  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .HOLD_READ(1'b0),
      .WIDTH(64),
      .DEPTH(256),
      .SEED_OFFSET(11),
      .NAME("1r1w_64x256_direct")
  ) u_1r1w_64x256_direct (
      .clk   (clk),
      .start (start),
      .done  (done[10]),
      .errors(errors[10]),
      .reads (reads[10])
  );

  ats_ram_harness #(
      .TWO_PORT(1'b1),
      .HOLD_READ(1'b0),
      .WIDTH(40),
      .DEPTH(1024),
      .SEED_OFFSET(12),
      .NAME("1r1w_40x1024_direct")
  ) u_1r1w_40x1024_direct (
      .clk   (clk),
      .start (start),
      .done  (done[11]),
      .errors(errors[11]),
      .reads (reads[11])
  );

  initial begin
    start = 1'b0;
    repeat (3) @(posedge clk);
    start = 1'b1;
  end

  // Finish
  initial begin
    int total;
    int min_reads;
    wait (&done);
    total = 0;
    min_reads = reads[0];
    foreach (errors[i]) begin
      total += errors[i];
      if (reads[i] < min_reads) min_reads = reads[i];
    end
    if (total != 0 || min_reads < 500)
      $fatal(1, "TEST FAILED with %0d errors, %0d reads", total, min_reads);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
