// Packer idle-close sweep

module ats_fi_packer_sweep #(
    parameter int NUM_QUEUES  = 520,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  enable,
    input  logic                                  write_valid,
    input  logic [               QUEUE_WIDTH-1:0] write_queue,
    input  logic                                  write_active,
    input  logic [ats_pkg::PACKER_TIME_WIDTH-1:0] write_stamp,
    input  logic [ats_pkg::PACKER_TIME_WIDTH-1:0] now,
    input  logic [      ats_pkg::TIMER_WIDTH-1:0] idle_limit,
    input  logic                                  busy_valid,
    input  logic [               QUEUE_WIDTH-1:0] busy_queue,
    output logic                                  close_valid,
    output logic [               QUEUE_WIDTH-1:0] close_queue,
    input  logic                                  close_take
);

  import ats_pkg::*;

  localparam int REQUEST_DEPTH = 4;
  localparam int REQUEST_COUNT_WIDTH = $clog2(REQUEST_DEPTH + 1);
  localparam logic [QUEUE_WIDTH-1:0] LAST_QUEUE = QUEUE_WIDTH'(NUM_QUEUES - 1);

  typedef struct packed {
    logic                         active;
    logic [PACKER_TIME_WIDTH-1:0] stamp;
  } stamp_t;

  logic [QUEUE_WIDTH-1:0] pointer_q;
  logic step;
  logic read;
  logic seen_valid_q;
  logic [QUEUE_WIDTH-1:0] seen_queue_q;
  stamp_t seen;
  logic [REQUEST_COUNT_WIDTH-1:0] request_count;
  logic request_push;
  // Requests never exceed the depth, because a step needs room for two in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic request_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // One entry per cycle while the request queue has room for the two in
  // flight. An entry being written is passed over, because a write always
  // leaves it fresh.
  assign step = enable && (request_count < REQUEST_COUNT_WIDTH'(REQUEST_DEPTH - 2));
  assign read = step && !(write_valid && write_queue == pointer_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q    <= '0;
      seen_valid_q <= 1'b0;
      seen_queue_q <= '0;
    end else begin
      if (step) pointer_q <= (pointer_q == LAST_QUEUE) ? '0 : pointer_q + 1'b1;
      seen_valid_q <= read;
      if (read) seen_queue_q <= pointer_q;
    end
  end

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(stamp_t)),
      .DEPTH     (NUM_QUEUES)
  ) u_stamp_ram (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(pointer_q),
      .rd_data(seen),
      .wr_en  (write_valid),
      .wr_addr(write_queue),
      .wr_data({write_active, write_stamp})
  );

  // Register the entry read, then turn it into a close request if it expired
  logic judged_valid_q;
  logic [QUEUE_WIDTH-1:0] judged_queue_q;
  stamp_t judged_q;
  logic [PACKER_TIME_WIDTH-1:0] idle_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_valid_q <= 1'b0;
    end else begin
      judged_valid_q <= seen_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seen_valid_q) begin
      judged_queue_q <= seen_queue_q;
      judged_q       <= seen;
    end
  end

  assign idle_time = now - judged_q.stamp;
  assign request_push = judged_valid_q && judged_q.active &&
      idle_time >= PACKER_TIME_WIDTH'(idle_limit) &&
      !(busy_valid && busy_queue == judged_queue_q);

  ats_fifo_flop #(
      .WIDTH(QUEUE_WIDTH),
      .DEPTH(REQUEST_DEPTH)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_push),
      .in_ready (request_ready),
      .in_data  (judged_queue_q),
      .out_valid(close_valid),
      .out_ready(close_take),
      .out_data (close_queue),
      .count    (request_count)
  );

endmodule
