// PE ingress

module ats_pe_ingress
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS  = 256
) (
    input logic clk,
    input logic rst_n,
    // Weights and buffer settings belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input pe_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done,
    // plane links
    output pcs_beat_t [NUM_LINKS-1:0] pe_pcs_tx,
    input pcs_beat_t [NUM_LINKS-1:0] pcs_pe_rx,
    input logic [NUM_LINKS-1:0] pcs_pe_lock,
    // route table access
    input logic table_req_valid,
    input table_req_t table_req,
    input logic [31:0] table_wdata_hi,
    output logic table_req_ready,
    output logic table_rsp_valid,
    output table_rsp_t table_rsp,
    output logic [31:0] table_rdata_hi,
    output logic table_init_done,
    // cell writes into the shared buffer
    output logic [NUM_LINKS-1:0] ingress_buffer_start_valid,
    output pe_cell_desc_t [NUM_LINKS-1:0] ingress_buffer_start,
    output logic [NUM_LINKS-1:0][BEAT_WIDTH-1:0] ingress_buffer_beat,
    output logic [NUM_LINKS-1:0] ingress_buffer_good,
    input logic [NUM_LINKS-1:0] buffer_ingress_full_drop,
    input logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_ingress_uc_over,
    input logic [NUM_LINKS-1:0] buffer_ingress_mcast_room,
    output logic [NUM_LINKS-1:0] ingress_buffer_mcast_open,
    // group lookups from replication, and the routes it maps members by
    input logic buffer_table_lookup_valid,
    input logic [GROUP_WIDTH-1:0] buffer_table_lookup_group,
    output logic table_buffer_lookup_ready,
    output logic table_buffer_lookup_rsp_valid,
    output logic [MAX_FI-1:0] table_buffer_lookup_mask,
    output pe_route_t [MAX_FI-1:0] route_buffer_table,
    // multicast allowance pool
    input logic [$clog2(PE_CELLS+1)-1:0] buffer_allow_freed,
    input logic [$clog2(PE_CELLS+1)-1:0] buffer_allow_free_cells,
    // cells from the shared buffer to each output link
    input logic [NUM_LINKS-1:0] buffer_link_beat_valid,
    input cell_beat_t [NUM_LINKS-1:0] buffer_link_beat,
    output logic [NUM_LINKS-1:0] link_buffer_cell_ready,
    output logic [NUM_LINKS-1:0] link_buffer_up,
    output logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] link_sched_paused,
    // state and events
    output link_state_e [NUM_LINKS-1:0] link_state,
    output link_events_t [NUM_LINKS-1:0] link_events,
    output pe_input_events_t [NUM_LINKS-1:0] input_events,
    output logic [NUM_LINKS-1:0] output_entry_drop,
    output logic [NUM_LINKS-1:0] input_refused,
    output pe_cell_desc_t [NUM_LINKS-1:0] input_refused_desc,
    output pe_link_stat_t [NUM_LINKS-1:0] link_stat,
    output logic [NUM_LINKS-1:0] input_mcast_room_drop
);

  pe_route_t [MAX_FI-1:0] route_table;
  logic [NUM_LINKS-1:0] up;
  logic [MAX_LINKS-1:0] up_all;
  logic [MAX_FI-1:0] reachable_q;
  logic [NUM_LINKS-1:0] session;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] mcast_wanted;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] mcast_sent;
  logic [NUM_LINKS-1:0][SEG_LEN_WIDTH-1:0] mcast_charge;
  logic [NUM_LINKS-1:0] mcast_reserve;
  logic [NUM_LINKS-1:0][SEG_LEN_WIDTH-1:0] mcast_release;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_outstanding;
  // The pool total and the grant pulses are only watched by checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_COUNT_WIDTH-1:0] allow_committed;
  logic [NUM_LINKS-1:0] allow_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_LINKS-1:0] rx_beat_valid;
  cell_beat_t [NUM_LINKS-1:0] rx_beat;
  logic [NUM_LINKS-1:0] link_rx_cell_good;
  logic [NUM_LINKS-1:0] rx_entry_valid;
  ctrl_entry_t [NUM_LINKS-1:0] rx_entry;
  logic [NUM_LINKS-1:0] tx_entry_valid;
  ctrl_entry_t [NUM_LINKS-1:0] tx_entry;
  logic [NUM_LINKS-1:0] tx_entry_ready;
  logic [NUM_LINKS-1:0] entry_route_drop;
  logic [NUM_LINKS-1:0] entry_overflow_drop;

  logic route_req_valid;
  logic route_req_ready;
  logic route_rsp_valid;
  table_rsp_t route_rsp;
  logic group_req_valid;
  logic group_req_ready;
  logic group_rsp_valid;
  table_rsp_t group_rsp;
  logic [31:0] group_rdata_hi;

  // Steer table requests; every other table id goes to the route table, which reads it as zero
  assign group_req_valid = table_req_valid && (table_req.table_id == TABLE_GROUP);
  assign route_req_valid = table_req_valid && (table_req.table_id != TABLE_GROUP);
  assign table_req_ready = (table_req.table_id == TABLE_GROUP) ? group_req_ready : route_req_ready;
  assign table_rsp_valid = route_rsp_valid || group_rsp_valid;
  assign table_rsp.rdata = (route_rsp_valid ? route_rsp.rdata : '0) |
      (group_rsp_valid ? group_rsp.rdata : '0);
  assign table_rdata_hi = group_rsp_valid ? group_rdata_hi : '0;

  ats_pe_route_table #(
      .NUM_LINKS(NUM_LINKS)
  ) u_route_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req_valid(route_req_valid),
      .table_req      (table_req),
      .table_req_ready(route_req_ready),
      .table_rsp_valid(route_rsp_valid),
      .table_rsp      (route_rsp),
      .route_table    (route_table)
  );

  assign route_buffer_table = route_table;

  ats_pe_group_table u_group_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_req_valid (group_req_valid),
      .table_req       (table_req),
      .table_wdata_hi  (table_wdata_hi),
      .table_req_ready (group_req_ready),
      .table_rsp_valid (group_rsp_valid),
      .table_rsp       (group_rsp),
      .table_rdata_hi  (group_rdata_hi),
      .lookup_valid    (buffer_table_lookup_valid),
      .lookup_group    (buffer_table_lookup_group),
      .lookup_ready    (table_buffer_lookup_ready),
      .lookup_rsp_valid(table_buffer_lookup_rsp_valid),
      .lookup_mask     (table_buffer_lookup_mask),
      .init_done       (table_init_done)
  );

  // Reachability: a destination is reached while its routed output is up
  assign up_all = MAX_LINKS'(up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reachable_q <= '0;
    end else begin
      for (int fi = 0; fi < MAX_FI; fi++) begin
        logic reach;
        reach = route_table[fi].valid && (int'(route_table[fi].out_link) < NUM_LINKS) &&
            up_all[route_table[fi].out_link];
        if (reach != reachable_q[fi]) reachable_q[fi] <= reach;
      end
    end
  end

  ats_pe_mcast_allow #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_mcast_allow (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_mcast_cap          (cfg.mcast_cap),
      .link_allow_session     (session),
      .link_allow_wanted      (mcast_wanted),
      .link_allow_sent        (mcast_sent),
      .input_allow_charge     (mcast_charge),
      .input_allow_reserve    (mcast_reserve),
      .input_allow_release    (mcast_release),
      .buffer_allow_freed     (buffer_allow_freed),
      .buffer_allow_free_cells(buffer_allow_free_cells),
      .allow_total            (allow_total),
      .allow_outstanding      (allow_outstanding),
      .allow_grant            (allow_grant),
      .allow_committed        (allow_committed)
  );

  // An admitted segment holds a place in its lane's close queue
  assign ingress_buffer_mcast_open = mcast_reserve;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : gen_link
    link_cfg_t link_cfg;
    frame_t link_frame;
    // A PE takes only pause, the multicast counts and the peer's state from
    // its peers; the identity is checked inside the link
    /* verilator lint_off UNUSEDSIGNAL */
    peer_identity_t peer;
    link_local_t rx_local;
    /* verilator lint_on UNUSEDSIGNAL */
    link_local_t tx_local;
    logic [NUM_CLASSES-1:0] paused_q;

    // Every link advertises the reachability and its own allowance
    assign tx_local = '{
            paused: '0,
            reachable: reachable_q,
            allow_total: allow_total[link],
            mcast_wanted: '0,
            mcast_sent: '0,
            peer_up: 1'b0
        };

    // A PE link checks that its peer is FI number link on this plane
    assign link_cfg = '{
            enable: cfg.link_enable[link] && init_done,
            is_pe: 1'b1,
            node_id: '0,
            plane_id: cfg.plane_id,
            link_id: LINK_ID_WIDTH'(link),
            check_peer: cfg.check_peer,
            expect_node_id: FI_ID_WIDTH'(link),
            expect_plane_id: cfg.plane_id,
            crc_error_limit: cfg.crc_error_limit,
            crc_error_window: cfg.crc_error_window,
            refresh_interval: cfg.refresh_interval
        };

    // Give every link a frame timer of its own. The copies leave reset
    // together and count in step with the core's timer, and none of them
    // drives more than its link.
    ats_frame_timer u_frame_timer (
        .clk            (clk),
        .rst_n          (rst_n),
        .frame_cycle    (link_frame.frame_cycle),
        .control_slot   (link_frame.control_slot),
        .data_slot      (link_frame.data_slot),
        .data_slot_index(link_frame.data_slot_index)
    );

    ats_link u_link (
        .clk           (clk),
        .rst_n         (rst_n),
        .frame         (link_frame),
        .cfg           (link_cfg),
        .link_pcs_tx   (pe_pcs_tx[link]),
        .pcs_link_rx   (pcs_pe_rx[link]),
        .pcs_link_lock (pcs_pe_lock[link]),
        .tx_cell_ready (link_buffer_cell_ready[link]),
        .tx_beat_valid (buffer_link_beat_valid[link]),
        .tx_beat       (buffer_link_beat[link]),
        .tx_entry_valid(tx_entry_valid[link]),
        .tx_entry      (tx_entry[link]),
        .tx_entry_ready(tx_entry_ready[link]),
        .tx_local      (tx_local),
        .rx_beat_valid (rx_beat_valid[link]),
        .rx_beat       (rx_beat[link]),
        .rx_cell_good  (link_rx_cell_good[link]),
        .rx_entry_valid(rx_entry_valid[link]),
        .rx_entry      (rx_entry[link]),
        .rx_local      (rx_local),
        .peer          (peer),
        .state         (link_state[link]),
        .events        (link_events[link])
    );

    assign up[link] = (link_state[link] == LINK_UP);

    // Multicast counts belong to a session: this link UP and its FI UP
    assign session[link] = up[link] && rx_local.peer_up;
    assign mcast_wanted[link] = rx_local.mcast_wanted;
    assign mcast_sent[link] = rx_local.mcast_sent;
    assign link_sched_paused[link] = rx_local.paused;

    // Count every change of the pause received
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        paused_q <= '0;
      end else begin
        paused_q <= rx_local.paused;
      end
    end

    assign link_stat[link].pause_received = (paused_q != rx_local.paused);

    ats_pe_input #(
        .NUM_LINKS (NUM_LINKS),
        .LINK_INDEX(link)
    ) u_input (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .frame                   (link_frame),
        .link_input_beat_valid   (rx_beat_valid[link]),
        .link_input_beat         (rx_beat[link]),
        .link_input_cell_good    (link_rx_cell_good[link]),
        .route_input_table       (route_table),
        .link_input_up           (up),
        .link_input_session      (session[link]),
        .buffer_input_uc_over    (buffer_ingress_uc_over),
        .allow_input_outstanding (allow_outstanding[link]),
        .buffer_input_mcast_room (buffer_ingress_mcast_room[link]),
        .input_buffer_start_valid(ingress_buffer_start_valid[link]),
        .input_buffer_start      (ingress_buffer_start[link]),
        .input_buffer_beat       (ingress_buffer_beat[link]),
        .input_buffer_good       (ingress_buffer_good[link]),
        .input_cell_accepted     (input_events[link].cell_accepted),
        .input_header_drop       (input_events[link].header_drop),
        .input_down_drop         (input_events[link].down_drop),
        .input_elastic_drop      (input_events[link].elastic_drop),
        .input_uc_refused        (input_refused[link]),
        .input_refused_desc      (input_refused_desc[link]),
        .input_mcast_charge      (mcast_charge[link]),
        .input_mcast_reserve     (mcast_reserve[link]),
        .input_mcast_release     (mcast_release[link]),
        .input_mcast_no_allowance(link_stat[link].mcast_no_allowance_drop),
        .input_mcast_room_drop   (input_mcast_room_drop[link])
    );

    assign input_events[link].full_drop = buffer_ingress_full_drop[link] &&
        !ingress_buffer_start[link].mcast;
    assign input_events[link].entry_route_drop = entry_route_drop[link];
    assign input_events[link].entry_overflow_drop = entry_overflow_drop[link];
  end

  assign link_buffer_up = up;

  ats_pe_entry_switch #(
      .NUM_LINKS(NUM_LINKS)
  ) u_entry_switch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_switch_entry_valid(rx_entry_valid),
      .link_switch_entry      (rx_entry),
      .route_switch_table     (route_table),
      .link_switch_up         (up),
      .switch_link_entry_valid(tx_entry_valid),
      .switch_link_entry      (tx_entry),
      .link_switch_entry_ready(tx_entry_ready),
      .switch_route_drop      (entry_route_drop),
      .switch_overflow_drop   (entry_overflow_drop),
      .switch_queue_drop      (output_entry_drop)
  );

endmodule
