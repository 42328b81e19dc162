// PE core

module ats_pe_core
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS  = 256
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              rst_n_sync,
    // plane links
    output pcs_beat_t         [NUM_LINKS-1:0] pe_pcs_tx,
    input  pcs_beat_t         [NUM_LINKS-1:0] pcs_pe_rx,
    input  logic              [NUM_LINKS-1:0] pcs_pe_lock,
    // configuration and tables
    input  pe_cfg_t                           cfg,
    input  logic                              table_req_valid,
    input  table_req_t                        table_req,
    input  logic              [         31:0] table_wdata_hi,
    output logic                              table_req_ready,
    output logic                              table_rsp_valid,
    output table_rsp_t                        table_rsp,
    output logic              [         31:0] table_rdata_hi,
    // status and events
    output logic                              init_done,
    output link_state_e       [NUM_LINKS-1:0] link_state,
    output link_events_t      [NUM_LINKS-1:0] link_events,
    output pe_input_events_t  [NUM_LINKS-1:0] input_events,
    output pe_output_events_t [NUM_LINKS-1:0] output_events,
    output pe_link_stat_t     [NUM_LINKS-1:0] link_stat,
    output pe_class_stat_t    [NUM_LINKS-1:0] class_stat,
    output logic                              mcast_room_drop
);

  logic core_rst_n;
  logic table_init_done;
  frame_t frame;

  logic [NUM_LINKS-1:0] start_valid;
  pe_cell_desc_t [NUM_LINKS-1:0] start;
  logic [NUM_LINKS-1:0][BEAT_WIDTH-1:0] beat;
  logic [NUM_LINKS-1:0] good;
  logic [NUM_LINKS-1:0] full_drop;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_ready;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_ready;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_seg_end;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] paused;
  logic [NUM_LINKS-1:0] pick_valid;
  pe_pick_t [NUM_LINKS-1:0] pick;
  logic [NUM_LINKS-1:0] pick_ready;
  logic [NUM_LINKS-1:0] up;
  logic [NUM_LINKS-1:0] cell_ready;
  logic [NUM_LINKS-1:0] out_beat_valid;
  cell_beat_t [NUM_LINKS-1:0] out_beat;
  logic [NUM_LINKS-1:0] cell_sent;
  logic [NUM_LINKS-1:0] cell_discarded;
  logic [NUM_LINKS-1:0] entry_drop;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_over;
  logic [NUM_LINKS-1:0] mcast_room;
  logic [NUM_LINKS-1:0] mcast_open;
  logic lookup_valid;
  logic [GROUP_WIDTH-1:0] lookup_group;
  logic lookup_ready;
  logic lookup_rsp_valid;
  logic [MAX_FI-1:0] lookup_mask;
  pe_route_t [MAX_FI-1:0] route_table;
  logic [$clog2(PE_CELLS+1)-1:0] allow_freed;
  logic [$clog2(PE_CELLS+1)-1:0] free_cells;
  logic [NUM_LINKS-1:0] refused;
  pe_cell_desc_t [NUM_LINKS-1:0] refused_desc;
  logic [NUM_LINKS-1:0] input_room_drop;
  logic [NUM_LINKS-1:0] mc_refused;
  logic [CLASS_WIDTH-1:0] mc_refused_class;
  logic [SEG_LEN_WIDTH-1:0] mc_refused_cells;
  logic [(NUM_LINKS+7)/8-1:0] lane_full_drop;
  pe_cell_desc_t [(NUM_LINKS+7)/8-1:0] lane_full_desc;

  ats_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (core_rst_n)
  );

  assign rst_n_sync = core_rst_n;

  ats_frame_timer u_frame_timer (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  // The group table sweep is the only initialization
  assign init_done = table_init_done;

  ats_pe_ingress #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_ingress (
      .clk                          (clk),
      .rst_n                        (core_rst_n),
      .cfg                          (cfg),
      .init_done                    (table_init_done),
      .pe_pcs_tx                    (pe_pcs_tx),
      .pcs_pe_rx                    (pcs_pe_rx),
      .pcs_pe_lock                  (pcs_pe_lock),
      .table_req_valid              (table_req_valid),
      .table_req                    (table_req),
      .table_wdata_hi               (table_wdata_hi),
      .table_req_ready              (table_req_ready),
      .table_rsp_valid              (table_rsp_valid),
      .table_rsp                    (table_rsp),
      .table_rdata_hi               (table_rdata_hi),
      .table_init_done              (table_init_done),
      .ingress_buffer_start_valid   (start_valid),
      .ingress_buffer_start         (start),
      .ingress_buffer_beat          (beat),
      .ingress_buffer_good          (good),
      .buffer_ingress_full_drop     (full_drop),
      .buffer_ingress_uc_over       (uc_over),
      .buffer_ingress_mcast_room    (mcast_room),
      .ingress_buffer_mcast_open    (mcast_open),
      .buffer_table_lookup_valid    (lookup_valid),
      .buffer_table_lookup_group    (lookup_group),
      .table_buffer_lookup_ready    (lookup_ready),
      .table_buffer_lookup_rsp_valid(lookup_rsp_valid),
      .table_buffer_lookup_mask     (lookup_mask),
      .route_buffer_table           (route_table),
      .buffer_allow_freed           (allow_freed),
      .buffer_allow_free_cells      (free_cells),
      .buffer_link_beat_valid       (out_beat_valid),
      .buffer_link_beat             (out_beat),
      .link_buffer_cell_ready       (cell_ready),
      .link_buffer_up               (up),
      .link_sched_paused            (paused),
      .link_state                   (link_state),
      .link_events                  (link_events),
      .input_events                 (input_events),
      .output_entry_drop            (entry_drop),
      .input_refused                (refused),
      .input_refused_desc           (refused_desc),
      .link_stat                    (link_stat),
      .input_mcast_room_drop        (input_room_drop)
  );

  ats_pe_buffer #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_buffer (
      .clk                          (clk),
      .rst_n                        (core_rst_n),
      .frame                        (frame),
      .ingress_buffer_start_valid   (start_valid),
      .ingress_buffer_start         (start),
      .ingress_buffer_beat          (beat),
      .ingress_buffer_good          (good),
      .buffer_ingress_full_drop     (full_drop),
      .cfg_alpha_shift              (cfg.alpha_shift),
      .buffer_ingress_uc_over       (uc_over),
      .buffer_ingress_mcast_room    (mcast_room),
      .ingress_buffer_mcast_open    (mcast_open),
      .buffer_table_lookup_valid    (lookup_valid),
      .buffer_table_lookup_group    (lookup_group),
      .table_buffer_lookup_ready    (lookup_ready),
      .table_buffer_lookup_rsp_valid(lookup_rsp_valid),
      .table_buffer_lookup_mask     (lookup_mask),
      .route_buffer_table           (route_table),
      .buffer_allow_freed           (allow_freed),
      .buffer_allow_free_cells      (free_cells),
      .buffer_refused_valid         (mc_refused),
      .buffer_refused_class         (mc_refused_class),
      .buffer_refused_cells         (mc_refused_cells),
      .buffer_full_drop_valid       (lane_full_drop),
      .buffer_full_drop_desc        (lane_full_desc),
      .buffer_sched_uc_ready        (uc_ready),
      .buffer_sched_mc_ready        (mc_ready),
      .buffer_sched_mc_seg_end      (mc_seg_end),
      .sched_buffer_pick_valid      (pick_valid),
      .sched_buffer_pick            (pick),
      .buffer_sched_pick_ready      (pick_ready),
      .link_buffer_up               (up),
      .link_buffer_cell_ready       (cell_ready),
      .buffer_link_beat_valid       (out_beat_valid),
      .buffer_link_beat             (out_beat),
      .buffer_cell_sent             (cell_sent),
      .buffer_cell_discarded        (cell_discarded)
  );

  pe_class_stat_t [NUM_LINKS-1:0] buffer_class_stat;

  ats_pe_class_stat #(
      .NUM_LINKS(NUM_LINKS)
  ) u_class_stat (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .input_stat_refused       (refused),
      .input_stat_refused_desc  (refused_desc),
      .buffer_stat_full_drop    (lane_full_drop),
      .buffer_stat_full_desc    (lane_full_desc),
      .buffer_stat_refused      (mc_refused),
      .buffer_stat_refused_class(mc_refused_class),
      .buffer_stat_refused_cells(mc_refused_cells),
      .class_stat               (buffer_class_stat)
  );

  // A multicast segment or cell dropped for lack of room is an error
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mcast_room_drop <= 1'b0;
    end else begin
      logic drop;
      drop = (input_room_drop != '0);
      for (int lane = 0; lane < (NUM_LINKS + 7) / 8; lane++) begin
        drop = drop || (lane_full_drop[lane] && lane_full_desc[lane].mcast);
      end
      mcast_room_drop <= drop;
    end
  end

  ats_pe_out_sched #(
      .NUM_LINKS(NUM_LINKS)
  ) u_out_sched (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .frame                  (frame),
      .cfg_out_weight         (cfg.out_weight),
      .buffer_sched_uc_ready  (uc_ready),
      .buffer_sched_mc_ready  (mc_ready),
      .buffer_sched_mc_seg_end(mc_seg_end),
      .link_sched_paused      (paused),
      .sched_buffer_pick_valid(pick_valid),
      .sched_buffer_pick      (pick),
      .buffer_sched_pick_ready(pick_ready)
  );

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      output_events[link] = '{
          cell_sent: cell_sent[link],
          cell_discarded: cell_discarded[link],
          entry_drop: entry_drop[link]
      };
    end
  end

  // Count a sent cell by the class in its header, which leaves with beat 0.
  // Threshold refusals and full drops by class belong to the buffer.
  // Only the class of the header is read
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t [NUM_LINKS-1:0] sent_header;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      sent_header[link] = out_beat[link].data[CHUNK_WIDTH-1:0];
      class_stat[link] = buffer_class_stat[link];
      class_stat[link].sent_valid = cell_sent[link];
      class_stat[link].sent_class = sent_header[link].traffic_class;
    end
  end

endmodule
