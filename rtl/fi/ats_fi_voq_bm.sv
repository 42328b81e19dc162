// FI VOQ buffer manager

module ats_fi_voq_bm #(
    parameter int NUM_FI = 64,
    parameter int VOQ_CELLS = 32768,
    parameter int NUM_PLANES = 8,
    parameter int BANKS = 8,
    parameter int WRITE_QUEUE_DEPTH = 2,
    parameter int NUM_QUEUES = NUM_FI * ats_pkg::NUM_CLASSES + ats_pkg::NUM_CLASSES,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,
    // Only the data slot flag and the admission fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ats_pkg::frame_t frame,
    input ats_pkg::fi_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Packer
    input ats_pkg::packer_bm_write_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_write,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COLUMNS-1:0] bm_packer_write_ready,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_link_valid,
    input ats_pkg::packer_bm_link_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_link,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::NUM_HOST_PORTS-1:0] bm_packer_link_ready,
    input ats_pkg::packer_bm_count_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_count,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_splice_valid,
    input ats_pkg::packer_bm_splice_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_splice,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] bm_packer_splice_ready,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] bm_packer_pool_valid,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_PTR_WIDTH-1:0] bm_packer_pool_cell,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_pool_pop,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] bm_packer_free_count,
    output logic [NUM_QUEUES-1:0] bm_packer_queue_over,
    output logic [ats_pkg::NUM_CLASSES-1:0] bm_packer_class_over,
    // Hosts
    output logic [NUM_QUEUES-1:0] bm_host_stop,
    // VOQ scheduler
    output logic bm_sched_seg_valid,
    output ats_pkg::seg_enqueue_t bm_sched_seg,
    input logic sched_bm_deq_valid,
    input ats_pkg::dequeue_req_t sched_bm_deq,
    // The request's queue from a register of its own, for the head reads
    input ats_pkg::voq_id_t sched_bm_deq_read_voq,
    output logic bm_sched_deq_valid,
    output ats_pkg::dequeue_rsp_t bm_sched_deq,
    // Spray
    input logic [NUM_PLANES-1:0] spray_bm_read_valid,
    input ats_pkg::cell_read_t [NUM_PLANES-1:0] spray_bm_read,
    output logic [NUM_PLANES-1:0] bm_spray_beat_valid,
    output ats_pkg::cell_beat_t [NUM_PLANES-1:0] bm_spray_beat,
    input logic spray_bm_free_valid,
    input ats_pkg::cell_read_t spray_bm_free,
    // Status
    output logic init_done,
    output logic [ats_pkg::NUM_CLASSES-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] stat_class_count,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stat_free_count,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stat_queued_count,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stat_in_read_count,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] stat_held_count,
    input logic [QUEUE_WIDTH-1:0] stat_queue_index,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stat_queue_count
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int PTR_WIDTH = $clog2(VOQ_CELLS);
  localparam int POOL_COUNT_WIDTH = $clog2(VOQ_CELLS / LANES + 1);

  if (NUM_FI < 4 || NUM_FI > MAX_FI) begin : gen_fi_check
    $error("ats_fi_voq_bm needs NUM_FI from 4 to 64");
  end
  if (VOQ_CELLS < 1024 || VOQ_CELLS > VOQ_BUFFER_CELLS || (1 << PTR_WIDTH) != VOQ_CELLS) begin : gen_cells_check
    $error("ats_fi_voq_bm needs VOQ_CELLS a power of two from 1,024 to 32,768");
  end

  // ---------------------------------------------------------------------------
  // Hold the free cells
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][PTR_WIDTH-1:0] pool_cell;
  logic [LANES-1:0][POOL_COUNT_WIDTH-1:0] pool_count;
  logic pool_init_done;

  ats_fi_voq_bm_pool #(
      .VOQ_CELLS  (VOQ_CELLS),
      .COUNT_WIDTH(POOL_COUNT_WIDTH)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .free_valid(spray_bm_free_valid),
      .free_cell (spray_bm_free.cell_ptr[PTR_WIDTH-1:0]),
      .pop       (packer_bm_pool_pop),
      .cell_valid(bm_packer_pool_valid),
      .cell_ptr  (pool_cell),
      .count     (pool_count),
      .init_done (pool_init_done)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_pool_out
    assign bm_packer_pool_cell[lane] = CELL_PTR_WIDTH'(pool_cell[lane]);
  end

  assign init_done = pool_init_done;

  // Derive the queue limit from the free cells
  logic [CELL_COUNT_WIDTH-1:0] free_total_q;
  logic [CELL_COUNT_WIDTH-1:0] queue_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total_q  <= '0;
      queue_limit_q <= '0;
    end else begin
      free_total_q <= CELL_COUNT_WIDTH'(pool_count[0]) + CELL_COUNT_WIDTH'(pool_count[1]) +
          CELL_COUNT_WIDTH'(pool_count[2]) + CELL_COUNT_WIDTH'(pool_count[3]);
      queue_limit_q <= free_total_q >> cfg.voq_alpha_shift;
    end
  end

  assign stat_free_count = free_total_q;
  assign bm_packer_free_count = free_total_q;

  // ---------------------------------------------------------------------------
  // Grant one splice per cycle
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] splice_gnt;
  logic [LANE_BITS-1:0] splice_index;
  logic splice_any;
  logic splice_valid_q;
  packer_bm_splice_t splice_q;

  ats_arb_rr #(
      .N(LANES)
  ) u_splice_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (packer_bm_splice_valid),
      .advance  (1'b1),
      .gnt      (splice_gnt),
      .gnt_index(splice_index),
      .gnt_valid(splice_any)
  );

  assign bm_packer_splice_ready = splice_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_valid_q <= 1'b0;
    end else begin
      splice_valid_q <= splice_any;
    end
  end

  always_ff @(posedge clk) begin
    if (splice_any) splice_q <= packer_bm_splice[splice_index];
  end

  // ---------------------------------------------------------------------------
  // Link the queues
  // ---------------------------------------------------------------------------
  ats_fi_voq_bm_queues #(
      .NUM_FI    (NUM_FI),
      .VOQ_CELLS (VOQ_CELLS),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_queues (
      .clk             (clk),
      .rst_n           (rst_n),
      .splice_valid    (splice_valid_q),
      .splice          (splice_q),
      .link_valid      (packer_bm_link_valid),
      .link            (packer_bm_link),
      .link_ready      (bm_packer_link_ready),
      .count_event     (packer_bm_count),
      .deq_valid       (sched_bm_deq_valid),
      .deq             (sched_bm_deq),
      .deq_read_voq    (sched_bm_deq_read_voq),
      .rsp_valid       (bm_sched_deq_valid),
      .rsp             (bm_sched_deq),
      .seg_valid       (bm_sched_seg_valid),
      .seg             (bm_sched_seg),
      .queue_limit     (queue_limit_q),
      .class_limit     (cfg.class_threshold),
      .stop_margin     (cfg.stop_margin),
      .stop_hysteresis (cfg.stop_hysteresis),
      .queue_over      (bm_packer_queue_over),
      .host_stop       (bm_host_stop),
      .class_over      (bm_packer_class_over),
      .class_count     (stat_class_count),
      .queued_total    (stat_queued_count),
      .stat_queue_index(stat_queue_index),
      .stat_queue_count(stat_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Store the cells
  // ---------------------------------------------------------------------------
  // Set the data slot flag in a register of its own, the way the frame timer
  // sets its control slot flag from the frame cycle. The flag gates every
  // bank read, and taken from the frame input it missed the clock at 32,768
  // cells, where each bank decodes sixteen macro rows. The cell buffer also
  // takes the flag of the next cycle, because it registers each read a cycle
  // ahead of its bank.
  localparam logic [5:0] LAST_DATA_CYCLE = 6'd31;

  logic data_slot_q;
  logic data_slot_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_slot_q      <= 1'b1;
      data_slot_next_q <= 1'b1;
    end else begin
      data_slot_q      <= (frame.frame_cycle != LAST_DATA_CYCLE);
      data_slot_next_q <= (frame.frame_cycle != LAST_DATA_CYCLE - 6'd1);
    end
  end

  ats_fi_voq_bm_cellbuf #(
      .VOQ_CELLS        (VOQ_CELLS),
      .NUM_PLANES       (NUM_PLANES),
      .BANKS            (BANKS),
      .WRITE_QUEUE_DEPTH(WRITE_QUEUE_DEPTH)
  ) u_cellbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .data_slot      (data_slot_q),
      .data_slot_next (data_slot_next_q),
      .write          (packer_bm_write),
      .write_ready    (bm_packer_write_ready),
      .read_valid     (spray_bm_read_valid),
      .read           (spray_bm_read),
      .beat_valid     (bm_spray_beat_valid),
      .beat           (bm_spray_beat),
      .free_valid     (spray_bm_free_valid),
      .free_cell      (spray_bm_free.cell_ptr[PTR_WIDTH-1:0])
  );

  // ---------------------------------------------------------------------------
  // Cells held by a port from its pool pop to the splice, and in read from the
  // dequeue to the free
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][CELL_COUNT_WIDTH-1:0] held_q;
  logic [CELL_COUNT_WIDTH-1:0] in_read_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_held
    logic pop;
    logic [CELL_COUNT_WIDTH-1:0] spliced;

    assign pop = packer_bm_pool_pop[lane] && bm_packer_pool_valid[lane];
    assign spliced = splice_gnt[lane] ? CELL_COUNT_WIDTH'(packer_bm_splice[lane].cells) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[lane] <= '0;
      end else if (pop || splice_gnt[lane]) begin
        held_q[lane] <= held_q[lane] + CELL_COUNT_WIDTH'(pop) - spliced;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_read_q <= '0;
    end else if (bm_sched_deq_valid || spray_bm_free_valid) begin
      in_read_q <= in_read_q + CELL_COUNT_WIDTH'(bm_sched_deq_valid) -
          CELL_COUNT_WIDTH'(spray_bm_free_valid);
    end
  end

  assign stat_held_count = held_q;
  assign stat_in_read_count = in_read_q;

endmodule
