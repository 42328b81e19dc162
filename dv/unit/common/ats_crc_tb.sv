// Beat CRC testbench

module ats_crc_tb
  import ats_common_tb_pkg::*;
  import ats_crc32_pkg::*;
;

  localparam int MAX_CYCLES = 20000;
  localparam int MIN_VECTORS = 500;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic beat_valid;
  logic beat_first;
  logic [255:0] beat_data;
  logic [31:0] crc_state;
  int errors;
  int vectors;
  tb_random rng;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_crc32_beat u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(beat_valid),
      .beat_first(beat_first),
      .beat_data (beat_data),
      .crc_state (crc_state)
  );

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  initial begin
    string path;
    string line;
    int file;
    int first;
    logic [255:0] data;
    logic [31:0] expected;
    logic [31:0] function_crc;
    logic [31:0] previous;
    int gap;

    errors = 0;
    vectors = 0;
    rng = new(plusarg_seed(1));
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/crc32_vectors.txt";
    beat_valid = 1'b0;
    beat_first = 1'b0;
    beat_data = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    @(negedge clk);
    if (crc_state !== 32'h0) fail($sformatf("crc_state %h after reset", crc_state));

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    $display("reading vectors from %s", path);
    previous = 32'h0;

    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %h %h", first, data, expected) != 3) begin
        fail($sformatf("unparsed vector line: %s", line));
        continue;
      end

      // Check both package functions on their own
      function_crc = crc32_update256((first != 0) ? 32'h0 : previous, data);
      if (function_crc !== expected)
        fail($sformatf("crc32_update256 gave %h, expected %h", function_crc, expected));
      function_crc = crc32_serial256((first != 0) ? 32'h0 : previous, data);
      if (function_crc !== expected)
        fail($sformatf("crc32_serial256 gave %h, expected %h", function_crc, expected));
      function_crc = (first != 0) ? 32'h0 : previous;
      for (int i = 0; i < 32; i++) function_crc = crc32_update8(function_crc, data[8*i+:8]);
      if (function_crc !== expected)
        fail($sformatf("crc32_update8 over the beat gave %h, expected %h", function_crc, expected));

      // Idle cycles with noise on the data and first inputs
      gap = rng.chance(30) ? int'(rng.range(1, 3)) : 0;
      repeat (gap) begin
        beat_valid = 1'b0;
        beat_first = rng.chance(50);
        beat_data  = rng.bits256();
        @(negedge clk);
        if (crc_state !== previous) fail("crc_state moved on an idle cycle");
      end

      // Send the beat and check the result a cycle later
      beat_valid = 1'b1;
      beat_first = (first != 0);
      beat_data  = data;
      @(negedge clk);
      beat_valid = 1'b0;
      if (crc_state !== expected)
        fail($sformatf("vector %0d: crc_state %h, expected %h", vectors, crc_state, expected));
      previous = expected;
      vectors++;
      if (vectors % 100 == 0) $display("%0d vectors checked", vectors);
    end
    $fclose(file);

    // Reset in mid-message clears the state
    beat_valid = 1'b1;
    beat_first = 1'b0;
    beat_data  = rng.bits256();
    @(negedge clk);
    #1 rst_n = 1'b0;
    #1;
    if (crc_state !== 32'h0) fail($sformatf("crc_state %h during reset", crc_state));
    @(negedge clk);
    rst_n = 1'b1;

    $display("%0d vectors, %0d errors", vectors, errors);
    if (errors != 0 || vectors < MIN_VECTORS)
      $fatal(1, "TEST FAILED with %0d errors, %0d vectors", errors, vectors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
