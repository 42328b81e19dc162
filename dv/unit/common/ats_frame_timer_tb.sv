// Frame timer testbench

module ats_frame_timer_tb;

  localparam int MAX_CYCLES = 5000;
  localparam int FRAME_CYCLES = 33;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [5:0] frame_cycle;
  logic control_slot;
  logic data_slot;
  logic [4:0] data_slot_index;
  int errors;
  int checks;
  int control_slots;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_frame_timer u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_cycle    (frame_cycle),
      .control_slot   (control_slot),
      .data_slot      (data_slot),
      .data_slot_index(data_slot_index)
  );

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Check the outputs against the expected cycle of the frame
  task automatic expect_cycle(int position);
    checks++;
    if (frame_cycle !== 6'(position))
      fail($sformatf("frame_cycle %0d, expected %0d", frame_cycle, position));
    if (control_slot !== (position == 32))
      fail($sformatf("control_slot %b at cycle %0d", control_slot, position));
    if (data_slot !== (position != 32))
      fail($sformatf("data_slot %b at cycle %0d", data_slot, position));
    if (position != 32 && data_slot_index !== 5'(position))
      fail($sformatf("data_slot_index %0d at cycle %0d", data_slot_index, position));
    if (control_slot === 1'b1) control_slots++;
  endtask

  // Run whole frames from a release of reset
  task automatic run_frames(int frames);
    for (int n = 0; n < frames * FRAME_CYCLES; n++) begin
      expect_cycle(n % FRAME_CYCLES);
      @(negedge clk);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    control_slots = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    @(negedge clk);
    $display("counting from the first cycle after reset");
    run_frames(5);

    // Reset in mid-frame, off the clock edge
    repeat (11) @(negedge clk);
    #2 rst_n = 1'b0;
    #1;
    $display("reset in mid-frame");
    checks++;
    if (frame_cycle !== 6'd0 || control_slot !== 1'b0) fail("outputs not cleared at reset");
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    @(negedge clk);
    run_frames(3);

    $display("%0d checks, %0d control slots, %0d errors", checks, control_slots, errors);
    if (errors != 0 || control_slots != 8) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
