// FI packer

module ats_fi_packer #(
    parameter int NUM_FI = 64,
    parameter int NUM_QUEUES = NUM_FI * ats_pkg::NUM_CLASSES + ats_pkg::NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,
    // Only the packer fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ats_pkg::fi_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Host ports
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] host_fi_tvalid,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] host_fi_tready,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::HOST_DATA_WIDTH-1:0] host_fi_tdata,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::HOST_KEEP_WIDTH-1:0] host_fi_tkeep,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] host_fi_tlast,
    input ats_pkg::host_rx_user_t [ats_pkg::NUM_HOST_PORTS-1:0] host_fi_tuser,
    // Buffer manager
    input logic bm_packer_init_done,
    output ats_pkg::packer_bm_write_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_write,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COLUMNS-1:0] bm_packer_write_ready,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_link_valid,
    output ats_pkg::packer_bm_link_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_link,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::NUM_HOST_PORTS-1:0] bm_packer_link_ready,
    output ats_pkg::packer_bm_count_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_count,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_splice_valid,
    output ats_pkg::packer_bm_splice_t [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_splice,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] bm_packer_splice_ready,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] bm_packer_pool_valid,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_PTR_WIDTH-1:0] bm_packer_pool_cell,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] packer_bm_pool_pop,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] bm_packer_free_count,
    input logic [NUM_QUEUES-1:0] bm_packer_queue_over,
    input logic [ats_pkg::NUM_CLASSES-1:0] bm_packer_class_over,
    // Status
    output logic init_done,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0] stat_drop,
    output ats_pkg::packet_drop_reason_e [ats_pkg::NUM_HOST_PORTS-1:0] stat_drop_reason,
    output ats_pkg::packer_drop_stat_t stat_voq_drop,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] stat_spare_count
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;

  if (NUM_FI < 4 || NUM_FI > MAX_FI) begin : gen_fi_check
    $error("ats_fi_packer needs NUM_FI from 4 to 64");
  end

  // Count cycles for idle stamps
  logic [PACKER_TIME_WIDTH-1:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Segment limit held within what a 7-bit length can reach after the
  // longest packet
  logic [SEG_LEN_WIDTH-1:0] seg_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_limit_q <= SEG_LEN_WIDTH'(1);
    end else if (cfg.seg_len_limit == '0) begin
      seg_limit_q <= SEG_LEN_WIDTH'(1);
    end else if (cfg.seg_len_limit > SEG_LEN_WIDTH'(PACKER_SEG_LEN_MAX)) begin
      seg_limit_q <= SEG_LEN_WIDTH'(PACKER_SEG_LEN_MAX);
    end else begin
      seg_limit_q <= cfg.seg_len_limit;
    end
  end

  // Run one pipeline per port
  logic [LANES-1:0] lane_init_done;
  packer_drop_stat_t [LANES-1:0] lane_drop_stat;
  logic [LANES-1:0] drop_stat_taken;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    ats_fi_packer_lane #(
        .NUM_FI    (NUM_FI),
        .PORT      (lane),
        .NUM_QUEUES(NUM_QUEUES)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .node_id     (cfg.node_id),
        .seg_limit   (seg_limit_q),
        .idle_limit  (cfg.idle_close_cycles),
        .now         (now_q),
        .host_tvalid (host_fi_tvalid[lane]),
        .host_tready (host_fi_tready[lane]),
        .host_tdata  (host_fi_tdata[lane]),
        .host_tkeep  (host_fi_tkeep[lane]),
        .host_tlast  (host_fi_tlast[lane]),
        .host_tuser  (host_fi_tuser[lane]),
        .bm_init_done(bm_packer_init_done),
        .write       (packer_bm_write[lane]),
        .write_ready (bm_packer_write_ready[lane]),
        .link_valid  (packer_bm_link_valid[lane]),
        .link        (packer_bm_link[lane]),
        .link_ready  (bm_packer_link_ready[lane]),
        .count_event (packer_bm_count[lane]),
        .splice_valid(packer_bm_splice_valid[lane]),
        .splice      (packer_bm_splice[lane]),
        .splice_ready(bm_packer_splice_ready[lane]),
        .pool_valid  (bm_packer_pool_valid[lane]),
        .pool_cell   (bm_packer_pool_cell[lane]),
        .pool_pop    (packer_bm_pool_pop[lane]),
        .free_count  (bm_packer_free_count),
        .queue_over  (bm_packer_queue_over),
        .class_over  (bm_packer_class_over),
        .init_done   (lane_init_done[lane]),
        .drop        (stat_drop[lane]),
        .drop_reason (stat_drop_reason[lane]),
        .drop_stat   (lane_drop_stat[lane]),
        .drop_stat_taken(drop_stat_taken[lane]),
        .spare_cells (stat_spare_count[lane])
    );
  end

  assign init_done = &lane_init_done;

  // Pass on one port's dropped cells per cycle, in rotating order
  logic [LANES-1:0] drop_request;
  logic [$clog2(LANES)-1:0] drop_index;
  logic drop_any;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_drop_request
    assign drop_request[lane] = lane_drop_stat[lane].valid;
  end

  ats_arb_rr #(
      .N(LANES)
  ) u_drop_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (drop_request),
      .advance  (1'b1),
      .gnt      (drop_stat_taken),
      .gnt_index(drop_index),
      .gnt_valid(drop_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_voq_drop <= '0;
    end else begin
      stat_voq_drop       <= lane_drop_stat[drop_index];
      stat_voq_drop.valid <= drop_any;
    end
  end

endmodule
