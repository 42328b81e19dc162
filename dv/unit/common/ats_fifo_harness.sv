// FIFO and register slice test harness

module ats_fifo_harness
  import ats_common_tb_pkg::*;
#(
    parameter int KIND = 0,
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int SEED_OFFSET = 0,
    parameter string NAME = "fifo"
) (
    input  logic clk,
    input  logic rst_n,
    output logic reset_ok,
    output logic done,
    output int   errors
);

  localparam int KIND_FLOP = 0;
  localparam int KIND_RAM = 1;
  localparam int KIND_SKID = 2;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int EXPECTED_LATENCY = (KIND == KIND_RAM) ? 3 : 1;

  // A full FIFO refuses a push even while it pops, so an entry holds its
  // place for latency plus one cycles and smaller depths stream slower
  localparam int RATE_DEPTH = EXPECTED_LATENCY + 1;
  localparam int EXPECTED_STREAM_POPS = (DEPTH >= RATE_DEPTH) ? 200 : 200 * DEPTH / RATE_DEPTH;

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  // Device under test
  if (KIND == KIND_FLOP) begin : gen_flop
    ats_fifo_flop #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else if (KIND == KIND_RAM) begin : gen_ram
    ats_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : gen_skid
    ats_skid_buffer #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;
  end

  // Scoreboard, updated in order with blocking assignments
  /* verilator lint_off BLKSEQ */
  logic [WIDTH-1:0] model[$];
  logic last_push;
  int pushes;
  int pops;
  int stream_pops;
  bit counting_stream;
  bit full_seen;

  initial begin
    errors = 0;
    pushes = 0;
    pops = 0;
    stream_pops = 0;
    counting_stream = 0;
    full_seen = 0;
    last_push = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      last_push <= 1'b0;
    end else begin
      // Check the state before the edge
      if (KIND != KIND_SKID && int'(count) != model.size()) begin
        $error("%s: count %0d, expected %0d", NAME, count, model.size());
        errors++;
      end
      if (in_ready !== (model.size() < DEPTH)) begin
        $error("%s: in_ready %b with %0d entries", NAME, in_ready, model.size());
        errors++;
      end
      if (KIND != KIND_RAM && out_valid !== (model.size() > 0)) begin
        $error("%s: out_valid %b with %0d entries", NAME, out_valid, model.size());
        errors++;
      end
      if (out_valid && model.size() == 0) begin
        $error("%s: out_valid while empty", NAME);
        errors++;
      end else if (out_valid && out_data !== model[0]) begin
        $error("%s: out_data %h, expected %h", NAME, out_data, model[0]);
        errors++;
      end
      if (model.size() == DEPTH) full_seen = 1;

      // Apply the transfers
      if (out_valid && out_ready && model.size() > 0) begin
        void'(model.pop_front());
        pops++;
        if (counting_stream) stream_pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
      last_push <= in_valid && in_ready;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Drive one cycle, holding an offered word until it is taken
  tb_random rng;
  logic released;

  task automatic drive(bit want_push, bit want_pop);
    @(negedge clk);
    if (!rst_n) begin
      in_valid  = 1'b0;
      out_ready = 1'b0;
      released  = 1'b0;
      return;
    end
    if (!released) begin
      // First cycle out of reset always offers a word
      released  = 1'b1;
      want_push = 1'b1;
    end
    if (!in_valid || last_push) begin
      in_valid = want_push;
      in_data  = WIDTH'(rng.bits256());
    end
    out_ready = want_pop;
  endtask

  task automatic random_phase(int cycles, int push_percent, int pop_percent);
    bit want_push;
    bit want_pop;
    repeat (cycles) begin
      want_push = rng.chance(push_percent);
      want_pop  = rng.chance(pop_percent);
      drive(want_push, want_pop);
    end
  endtask

  initial begin
    int latency;
    int full_pushes;
    rng = new(plusarg_seed(1) + SEED_OFFSET);
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    released = 1'b0;
    reset_ok = 1'b0;
    done = 1'b0;
    wait (rst_n === 1'b1);

    // Random traffic, balanced then bursty
    $display("%s: random traffic", NAME);
    random_phase(1500, 50, 50);
    random_phase(500, 80, 30);
    random_phase(500, 30, 80);

    // Fill and push against full
    $display("%s: fill to full", NAME);
    do drive(1'b1, 1'b0); while (model.size() < DEPTH);
    drive(1'b1, 1'b0);
    full_pushes = pushes;
    repeat (8) drive(1'b1, 1'b0);
    if (pushes != full_pushes) begin
      $error("%s: %0d pushes accepted while full", NAME, pushes - full_pushes);
      errors++;
    end

    // Drain to empty
    $display("%s: drain to empty", NAME);
    while (model.size() > 0 || in_valid) drive(1'b0, 1'b1);
    repeat (8) begin
      bit want_pop;
      want_pop = rng.chance(50);
      drive(1'b0, want_pop);
    end

    // Push-to-out latency
    drive(1'b1, 1'b0);
    latency = 0;
    drive(1'b0, 1'b0);
    while (!out_valid && latency < 20) begin
      latency++;
      drive(1'b0, 1'b0);
    end
    latency++;
    $display("%s: push-to-out latency %0d cycles", NAME, latency);
    if (latency != EXPECTED_LATENCY) begin
      $error("%s: latency %0d, expected %0d", NAME, latency, EXPECTED_LATENCY);
      errors++;
    end
    while (model.size() > 0) drive(1'b0, 1'b1);

    // Streaming rate
    $display("%s: streaming", NAME);
    repeat (10) drive(1'b1, 1'b1);
    counting_stream = 1;
    repeat (200) drive(1'b1, 1'b1);
    counting_stream = 0;
    $display("%s: %0d pops in 200 streaming cycles, %0d pushes so far", NAME, stream_pops, pushes);
    if (stream_pops != EXPECTED_STREAM_POPS) begin
      $error("%s: streaming rate %0d of 200, expected %0d", NAME, stream_pops,
             EXPECTED_STREAM_POPS);
      errors++;
    end

    // Random traffic across a reset
    $display("%s: random traffic across reset", NAME);
    reset_ok = 1'b1;
    random_phase(1500, 60, 60);
    random_phase(300, 0, 100);

    if (pushes < 1000 || pops < 1000 || !full_seen) begin
      $error("%s: too little activity (%0d pushes, %0d pops, full %b)", NAME, pushes, pops,
             full_seen);
      errors++;
    end
    $display("%s: done, %0d pushes, %0d pops, %0d errors", NAME, pushes, pops, errors);
    done = 1'b1;
  end

endmodule
