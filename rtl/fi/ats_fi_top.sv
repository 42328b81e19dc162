// Fabric interface top

module ats_fi_top
  import ats_pkg::*;
#(
    parameter int NUM_FI       = 64,
    parameter int NUM_PLANES   = 8,
    parameter int VOQ_CELLS    = 32768,
    parameter int EGRESS_CELLS = 4096
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Host ports toward the fabric
    input  logic          [NUM_HOST_PORTS-1:0]                    host_fi_tvalid,
    output logic          [NUM_HOST_PORTS-1:0]                    host_fi_tready,
    input  logic          [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] host_fi_tdata,
    input  logic          [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] host_fi_tkeep,
    input  logic          [NUM_HOST_PORTS-1:0]                    host_fi_tlast,
    input  host_rx_user_t [NUM_HOST_PORTS-1:0]                    host_fi_tuser,
    output logic          [ FI_MAX_QUEUES-1:0]                    fi_host_stop,
    // Host ports from the fabric
    output logic          [NUM_HOST_PORTS-1:0]                    fi_host_tvalid,
    input  logic          [NUM_HOST_PORTS-1:0]                    fi_host_tready,
    output logic          [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] fi_host_tdata,
    output logic          [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] fi_host_tkeep,
    output logic          [NUM_HOST_PORTS-1:0]                    fi_host_tlast,
    output host_tx_user_t [NUM_HOST_PORTS-1:0]                    fi_host_tuser,
    // Plane links
    output pcs_beat_t     [    NUM_PLANES-1:0]                    fi_pcs_tx,
    input  pcs_beat_t     [    NUM_PLANES-1:0]                    pcs_fi_rx,
    input  logic          [    NUM_PLANES-1:0]                    pcs_fi_lock,
    // APB4
    input  logic                                                  apb_psel,
    input  logic                                                  apb_penable,
    input  logic                                                  apb_pwrite,
    input  logic          [APB_ADDR_WIDTH-1:0]                    apb_paddr,
    input  logic          [APB_DATA_WIDTH-1:0]                    apb_pwdata,
    input  logic          [                 3:0]                  apb_pstrb,
    input  logic          [                 2:0]                  apb_pprot,
    output logic          [APB_DATA_WIDTH-1:0]                    apb_prdata,
    output logic                                                  apb_pready,
    output logic                                                  apb_pslverr,
    output logic                                                  irq
);

  localparam int NUM_QUEUES = NUM_FI * NUM_CLASSES + NUM_CLASSES;

  // ---------------------------------------------------------------------------
  // Reset and frame
  // ---------------------------------------------------------------------------
  logic   core_rst_n;
  frame_t frame;

  ats_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (core_rst_n)
  );

  ats_frame_timer u_frame_timer (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  // ---------------------------------------------------------------------------
  // CSR
  // ---------------------------------------------------------------------------
  fi_cfg_t                          cfg;
  pe_cfg_t                          csr_pe_cfg_unused;
  logic                             ctrl_enable;
  link_cfg_t    [NUM_PLANES-1:0]    link_cfg;
  logic                             csr_table_req_valid;
  table_req_t                       csr_table_req;
  logic         [31:0]              csr_table_wdata_hi;
  logic                             csr_table_req_ready;
  logic                             table_csr_rsp_valid;
  table_rsp_t                       table_csr_rsp;
  logic                             chip_init_done;
  logic                             csr_init_done;
  link_state_e  [NUM_PLANES-1:0]    link_state;
  link_state_e  [NUM_PLANES-1:0]    link_own_state;
  link_events_t [NUM_PLANES-1:0]    link_events;
  fi_voq_stat_t                     voq_stat;
  fi_host_stat_t [NUM_HOST_PORTS-1:0] host_stat;
  fi_class_stat_t                   class_stat;
  fi_plane_stat_t [NUM_PLANES-1:0]  plane_stat;
  fi_chip_stat_t                    chip_stat;
  fi_error_events_t                 error_events;

  ats_csr #(
      .IS_PE     (1'b0),
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES),
      .NUM_LINKS (NUM_PLANES),
      .VOQ_CELLS (VOQ_CELLS),
      .PE_CELLS  (64),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_csr (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq),
      .fi_cfg             (cfg),
      .pe_cfg             (csr_pe_cfg_unused),
      .ctrl_enable        (ctrl_enable),
      .link_cfg           (link_cfg),
      .csr_table_req_valid(csr_table_req_valid),
      .csr_table_req      (csr_table_req),
      .csr_table_wdata_hi (csr_table_wdata_hi),
      .csr_table_req_ready(csr_table_req_ready),
      .table_csr_rsp_valid(table_csr_rsp_valid),
      .table_csr_rsp      (table_csr_rsp),
      .table_csr_rdata_hi (32'd0),
      .init_done          (chip_init_done),
      .csr_init_done      (csr_init_done),
      .link_state         (link_state),
      .link_events        (link_events),
      .fi_voq_stat        (voq_stat),
      .fi_host_stat       (host_stat),
      .fi_class_stat      (class_stat),
      .fi_plane_stat      (plane_stat),
      .fi_chip_stat       (chip_stat),
      .fi_errors          (error_events),
      .pe_input_events    ('0),
      .pe_output_events   ('0),
      .pe_link_stat       ('0),
      .pe_class_stat      ('0),
      .pe_errors          ('0)
  );

  // ---------------------------------------------------------------------------
  // Packer and VOQ buffer manager
  // ---------------------------------------------------------------------------
  logic                                                  host_gate;
  logic [NUM_HOST_PORTS-1:0]                             packer_tready;
  logic                                                  bm_packer_init_done;
  logic                                                  packer_init_done;
  packer_bm_write_t [NUM_HOST_PORTS-1:0]                 packer_bm_write;
  logic [NUM_HOST_PORTS-1:0][CELL_COLUMNS-1:0]           bm_packer_write_ready;
  logic [NUM_HOST_PORTS-1:0]                             packer_bm_link_valid;
  packer_bm_link_t [NUM_HOST_PORTS-1:0]                  packer_bm_link;
  logic [NUM_HOST_PORTS-1:0]                             packer_bm_splice_valid;
  packer_bm_splice_t [NUM_HOST_PORTS-1:0]                packer_bm_splice;
  logic [NUM_HOST_PORTS-1:0]                             bm_packer_splice_ready;
  logic [NUM_HOST_PORTS-1:0]                             bm_packer_pool_valid;
  logic [NUM_HOST_PORTS-1:0][CELL_PTR_WIDTH-1:0]         bm_packer_pool_cell;
  logic [NUM_HOST_PORTS-1:0]                             packer_bm_pool_pop;
  logic [CELL_COUNT_WIDTH-1:0]                           bm_packer_free_count;
  logic [NUM_HOST_PORTS-1:0][NUM_HOST_PORTS-1:0]         bm_packer_link_ready;
  packer_bm_count_t [NUM_HOST_PORTS-1:0]                 packer_bm_count;
  packet_drop_reason_e [NUM_HOST_PORTS-1:0]              packer_drop_reason;
  packer_drop_stat_t                                     packer_voq_drop;
  logic [NUM_QUEUES-1:0]                                 bm_packer_queue_over;
  logic [NUM_QUEUES-1:0]                                 bm_host_stop;
  logic [NUM_CLASSES-1:0]                                bm_packer_class_over;
  logic [NUM_HOST_PORTS-1:0]                             packer_drop;
  logic [NUM_HOST_PORTS-1:0][CELL_COUNT_WIDTH-1:0]       packer_spare_count;
  logic                                                  bm_sched_seg_valid;
  seg_enqueue_t                                          bm_sched_seg;
  logic                                                  sched_bm_deq_valid;
  dequeue_req_t                                          sched_bm_deq;
  voq_id_t                                               sched_bm_deq_read_voq;
  logic                                                  sched_deq_valid;
  dequeue_req_t                                          sched_deq;
  logic                                                  bm_sched_deq_valid;
  dequeue_rsp_t                                          bm_sched_deq;
  logic [NUM_PLANES-1:0]                                 spray_bm_read_valid;
  cell_read_t [NUM_PLANES-1:0]                           spray_bm_read;
  logic [NUM_PLANES-1:0]                                 bm_spray_beat_valid;
  cell_beat_t [NUM_PLANES-1:0]                           bm_spray_beat;
  logic                                                  spray_bm_free_valid;
  cell_read_t                                            spray_bm_free;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0]          bm_class_count;
  logic [CELL_COUNT_WIDTH-1:0]                           bm_free_count;
  logic [CELL_COUNT_WIDTH-1:0]                           bm_queued_count;
  logic [CELL_COUNT_WIDTH-1:0]                           bm_in_read_count;
  logic [NUM_HOST_PORTS-1:0][CELL_COUNT_WIDTH-1:0]       bm_held_count;
  logic [CELL_COUNT_WIDTH-1:0]                           bm_queue_count;

  // Host ports take nothing until the chip is initialized and enabled
  assign host_gate      = ctrl_enable && chip_init_done;
  assign host_fi_tready = packer_tready & {NUM_HOST_PORTS{host_gate}};

  ats_fi_packer #(
      .NUM_FI(NUM_FI)
  ) u_packer (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cfg                   (cfg),
      .host_fi_tvalid        (host_fi_tvalid & {NUM_HOST_PORTS{host_gate}}),
      .host_fi_tready        (packer_tready),
      .host_fi_tdata         (host_fi_tdata),
      .host_fi_tkeep         (host_fi_tkeep),
      .host_fi_tlast         (host_fi_tlast),
      .host_fi_tuser         (host_fi_tuser),
      .bm_packer_init_done   (bm_packer_init_done),
      .packer_bm_write       (packer_bm_write),
      .bm_packer_write_ready (bm_packer_write_ready),
      .packer_bm_link_valid  (packer_bm_link_valid),
      .packer_bm_link        (packer_bm_link),
      .bm_packer_link_ready  (bm_packer_link_ready),
      .packer_bm_count       (packer_bm_count),
      .packer_bm_splice_valid(packer_bm_splice_valid),
      .packer_bm_splice      (packer_bm_splice),
      .bm_packer_splice_ready(bm_packer_splice_ready),
      .bm_packer_pool_valid  (bm_packer_pool_valid),
      .bm_packer_pool_cell   (bm_packer_pool_cell),
      .packer_bm_pool_pop    (packer_bm_pool_pop),
      .bm_packer_free_count  (bm_packer_free_count),
      .bm_packer_queue_over  (bm_packer_queue_over),
      .bm_packer_class_over  (bm_packer_class_over),
      .init_done             (packer_init_done),
      .stat_drop             (packer_drop),
      .stat_drop_reason      (packer_drop_reason),
      .stat_voq_drop         (packer_voq_drop),
      .stat_spare_count      (packer_spare_count)
  );

  // Place the multicast stops at their full-size index
  always_comb begin
    fi_host_stop = '0;
    fi_host_stop[NUM_FI*NUM_CLASSES-1:0] = bm_host_stop[NUM_FI*NUM_CLASSES-1:0];
    fi_host_stop[NUM_UNICAST_VOQS+:NUM_CLASSES] = bm_host_stop[NUM_FI*NUM_CLASSES+:NUM_CLASSES];
  end

  ats_fi_voq_bm #(
      .NUM_FI    (NUM_FI),
      .VOQ_CELLS (VOQ_CELLS),
      .NUM_PLANES(NUM_PLANES)
  ) u_voq_bm (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .frame                 (frame),
      .cfg                   (cfg),
      .packer_bm_write       (packer_bm_write),
      .bm_packer_write_ready (bm_packer_write_ready),
      .packer_bm_link_valid  (packer_bm_link_valid),
      .packer_bm_link        (packer_bm_link),
      .bm_packer_link_ready  (bm_packer_link_ready),
      .packer_bm_count       (packer_bm_count),
      .packer_bm_splice_valid(packer_bm_splice_valid),
      .packer_bm_splice      (packer_bm_splice),
      .bm_packer_splice_ready(bm_packer_splice_ready),
      .bm_packer_pool_valid  (bm_packer_pool_valid),
      .bm_packer_pool_cell   (bm_packer_pool_cell),
      .packer_bm_pool_pop    (packer_bm_pool_pop),
      .bm_packer_free_count  (bm_packer_free_count),
      .bm_packer_queue_over  (bm_packer_queue_over),
      .bm_packer_class_over  (bm_packer_class_over),
      .bm_host_stop          (bm_host_stop),
      .bm_sched_seg_valid    (bm_sched_seg_valid),
      .bm_sched_seg          (bm_sched_seg),
      .sched_bm_deq_valid    (sched_bm_deq_valid),
      .sched_bm_deq          (sched_bm_deq),
      .sched_bm_deq_read_voq (sched_bm_deq_read_voq),
      .bm_sched_deq_valid    (bm_sched_deq_valid),
      .bm_sched_deq          (bm_sched_deq),
      .spray_bm_read_valid   (spray_bm_read_valid),
      .spray_bm_read         (spray_bm_read),
      .bm_spray_beat_valid   (bm_spray_beat_valid),
      .bm_spray_beat         (bm_spray_beat),
      .spray_bm_free_valid   (spray_bm_free_valid),
      .spray_bm_free         (spray_bm_free),
      .init_done             (bm_packer_init_done),
      .stat_class_count      (bm_class_count),
      .stat_free_count       (bm_free_count),
      .stat_queued_count     (bm_queued_count),
      .stat_in_read_count    (bm_in_read_count),
      .stat_held_count       (bm_held_count),
      .stat_queue_index      ('0),
      .stat_queue_count      (bm_queue_count)
  );

  // ---------------------------------------------------------------------------
  // VOQ scheduler and spray
  // ---------------------------------------------------------------------------
  logic                                      sched_spray_alloc_valid;
  spray_alloc_t                              sched_spray_alloc;
  mcast_head_t [NUM_CLASSES-1:0]             sched_spray_mcast_head;
  logic [NUM_CLASSES-1:0]                    spray_sched_mcast_ok;
  logic                                      sched_spray_desc_valid;
  cell_desc_t                                sched_spray_desc;
  logic [NUM_FI-1:0]                         spray_sched_room;
  logic [PLANE_ID_WIDTH:0]                   spray_sched_planes_up;
  logic                                      spray_sched_discard_valid;
  discard_note_t                             spray_sched_discard;
  logic                                      spray_hub_cut_valid;
  mcast_cut_t                                spray_hub_cut;
  logic                                      hub_sched_entry_valid;
  ctrl_entry_t                               hub_sched_entry;
  logic                                      sched_hub_entry_valid;
  ctrl_entry_t                               sched_hub_entry;
  logic                                      hub_sched_entry_ready;
  logic                                      sched_grant_dropped;
  logic                                      session_sched_flush_valid;
  logic [FI_ID_WIDTH-1:0]                    session_sched_flush_dest;
  logic                                      sched_session_flush_ready;
  logic [NUM_PLANES-1:0]                     link_cell_ready;
  link_local_t [NUM_PLANES-1:0]              link_rx_local;
  logic [NUM_PLANES-1:0]                     spray_link_beat_valid;
  cell_beat_t [NUM_PLANES-1:0]               spray_link_beat;
  logic [NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] spray_link_mcast_wanted;
  logic [NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] spray_link_mcast_sent;
  logic                                      spray_queue_over;

  assign sched_bm_deq_valid = sched_deq_valid;
  assign sched_bm_deq       = sched_deq;

  ats_fi_voq_sched #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES),
      .VOQ_CELLS (VOQ_CELLS)
  ) u_voq_sched (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .frame                    (frame),
      .cfg                      (cfg),
      .bm_sched_seg_valid       (bm_sched_seg_valid),
      .bm_sched_seg             (bm_sched_seg),
      .sched_bm_deq_valid       (sched_deq_valid),
      .sched_bm_deq             (sched_deq),
      .sched_bm_deq_read_voq    (sched_bm_deq_read_voq),
      .bm_sched_deq_valid       (bm_sched_deq_valid),
      .bm_sched_deq             (bm_sched_deq),
      .sched_spray_alloc_valid  (sched_spray_alloc_valid),
      .sched_spray_alloc        (sched_spray_alloc),
      .sched_spray_mcast_head   (sched_spray_mcast_head),
      .spray_sched_mcast_ok     (spray_sched_mcast_ok),
      .sched_spray_desc_valid   (sched_spray_desc_valid),
      .sched_spray_desc         (sched_spray_desc),
      .spray_sched_room         (spray_sched_room),
      .spray_sched_planes_up    (spray_sched_planes_up),
      .spray_sched_discard_valid(spray_sched_discard_valid),
      .spray_sched_discard      (spray_sched_discard),
      .hub_sched_entry_valid    (hub_sched_entry_valid),
      .hub_sched_entry          (hub_sched_entry),
      .sched_hub_entry_valid    (sched_hub_entry_valid),
      .sched_hub_entry          (sched_hub_entry),
      .hub_sched_entry_ready    (hub_sched_entry_ready),
      .session_sched_flush_valid(session_sched_flush_valid),
      .session_sched_flush_dest (session_sched_flush_dest),
      .sched_session_flush_ready(sched_session_flush_ready),
      .sched_grant_dropped      (sched_grant_dropped)
  );

  ats_fi_spray #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_spray (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .frame                    (frame),
      .cfg                      (cfg),
      .sched_spray_alloc_valid  (sched_spray_alloc_valid),
      .sched_spray_alloc        (sched_spray_alloc),
      .sched_spray_mcast_head   (sched_spray_mcast_head),
      .spray_sched_mcast_ok     (spray_sched_mcast_ok),
      .sched_spray_desc_valid   (sched_spray_desc_valid),
      .sched_spray_desc         (sched_spray_desc),
      .spray_sched_room         (spray_sched_room),
      .spray_sched_planes_up    (spray_sched_planes_up),
      .spray_sched_discard_valid(spray_sched_discard_valid),
      .spray_sched_discard      (spray_sched_discard),
      .spray_hub_cut_valid      (spray_hub_cut_valid),
      .spray_hub_cut            (spray_hub_cut),
      .spray_bm_read_valid      (spray_bm_read_valid),
      .spray_bm_read            (spray_bm_read),
      .bm_spray_beat_valid      (bm_spray_beat_valid),
      .bm_spray_beat            (bm_spray_beat),
      .spray_bm_free_valid      (spray_bm_free_valid),
      .spray_bm_free            (spray_bm_free),
      .link_spray_state         (link_state),
      .link_spray_cell_ready    (link_cell_ready),
      .link_spray_local         (link_rx_local),
      .spray_link_beat_valid    (spray_link_beat_valid),
      .spray_link_beat          (spray_link_beat),
      .spray_link_mcast_wanted  (spray_link_mcast_wanted),
      .spray_link_mcast_sent    (spray_link_mcast_sent),
      .spray_csr_queue_over     (spray_queue_over)
  );

  // ---------------------------------------------------------------------------
  // Plane links and the entry hub
  // ---------------------------------------------------------------------------
  logic [NUM_PLANES-1:0]              link_entry_ready;
  logic [NUM_PLANES-1:0]              hub_link_entry_valid;
  ctrl_entry_t [NUM_PLANES-1:0]       hub_link_entry;
  logic [NUM_PLANES-1:0]              link_rx_beat_valid;
  cell_beat_t [NUM_PLANES-1:0]        link_rx_beat;
  logic [NUM_PLANES-1:0]              link_rx_cell_good;
  logic [NUM_PLANES-1:0]              link_up;
  logic [NUM_PLANES-1:0]              link_rx_entry_valid;
  ctrl_entry_t [NUM_PLANES-1:0]       link_rx_entry;
  peer_identity_t [NUM_PLANES-1:0]    link_peer;
  logic [NUM_PLANES-1:0][MAX_FI-1:0]  link_reachable;
  logic [NUM_CLASSES-1:0]             egress_link_paused;
  link_local_t [NUM_PLANES-1:0]       fi_tx_local;
  logic                               session_link_hold;

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_tx_local
    assign fi_tx_local[plane] = '{
            paused: egress_link_paused,
            reachable: '0,
            allow_total: '0,
            mcast_wanted: spray_link_mcast_wanted[plane],
            mcast_sent: spray_link_mcast_sent[plane],
            peer_up: 1'b0
        };
  end

  // Register the link states at the links' border, because a state read
  // straight from the link loads its state register with every unit of the
  // chip. The other units see a change one cycle later.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) link_state[plane] <= LINK_DOWN;
    end else begin
      link_state <= link_own_state;
    end
  end

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_link_up
    assign link_up[plane] = link_state[plane] == LINK_UP;
  end

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_link
    ats_link u_link (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .frame         (frame),
        .cfg           (link_cfg[plane]),
        .link_pcs_tx   (fi_pcs_tx[plane]),
        .pcs_link_rx   (pcs_fi_rx[plane]),
        .pcs_link_lock (pcs_fi_lock[plane] && chip_init_done && !session_link_hold),
        .tx_cell_ready (link_cell_ready[plane]),
        .tx_beat_valid (spray_link_beat_valid[plane]),
        .tx_beat       (spray_link_beat[plane]),
        .tx_entry_valid(hub_link_entry_valid[plane]),
        .tx_entry      (hub_link_entry[plane]),
        .tx_entry_ready(link_entry_ready[plane]),
        .tx_local      (fi_tx_local[plane]),
        .rx_beat_valid (link_rx_beat_valid[plane]),
        .rx_beat       (link_rx_beat[plane]),
        .rx_cell_good  (link_rx_cell_good[plane]),
        .rx_entry_valid(link_rx_entry_valid[plane]),
        .rx_entry      (link_rx_entry[plane]),
        .rx_local      (link_rx_local[plane]),
        .peer          (link_peer[plane]),
        .state         (link_own_state[plane]),
        .events        (link_events[plane])
    );

    assign link_reachable[plane] = link_rx_local[plane].reachable;
  end

  logic                    hub_credit_entry_valid;
  ctrl_entry_t             hub_credit_entry;
  logic                    credit_hub_entry_valid;
  ctrl_entry_t             credit_hub_entry;
  logic                    hub_credit_entry_ready;
  logic [NUM_PLANES-1:0]   entry_rx_foreign;
  logic [NUM_PLANES-1:0]   entry_rx_overflow;
  logic                    entry_tx_no_plane;
  logic                    entry_tx_cut_drop;
  logic                    hub_egress_cut_valid;
  mcast_cut_t              hub_egress_cut;
  logic [NUM_FI-1:0]       session_open;
  logic                    hub_session_entry_valid;
  logic [FI_ID_WIDTH-1:0]  hub_session_entry_source;
  logic                    hub_session_entry_ack;
  logic                    hub_session_entry_up;
  logic [1:0]              hub_session_other_valid;
  logic [1:0][FI_ID_WIDTH-1:0] hub_session_other_source;
  logic [1:0]              entry_rx_session_drop;
  logic                    session_hub_entry_valid;
  ctrl_entry_t             session_hub_entry;
  logic                    hub_session_entry_ready;

  ats_fi_entry_rx #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_entry_rx (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .node_id               (cfg.node_id),
      .rx_entry_valid        (link_rx_entry_valid),
      .rx_entry              (link_rx_entry),
      .hub_sched_entry_valid (hub_sched_entry_valid),
      .hub_sched_entry       (hub_sched_entry),
      .hub_credit_entry_valid(hub_credit_entry_valid),
      .hub_credit_entry      (hub_credit_entry),
      .hub_egress_cut_valid  (hub_egress_cut_valid),
      .hub_egress_cut        (hub_egress_cut),
      .session_open          (session_open),
      .hub_session_entry_valid(hub_session_entry_valid),
      .hub_session_entry_source(hub_session_entry_source),
      .hub_session_entry_ack (hub_session_entry_ack),
      .hub_session_entry_up  (hub_session_entry_up),
      .hub_session_other_valid(hub_session_other_valid),
      .hub_session_other_source(hub_session_other_source),
      .event_session_drop    (entry_rx_session_drop),
      .event_foreign         (entry_rx_foreign),
      .event_overflow        (entry_rx_overflow)
  );

  ats_fi_entry_tx #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_entry_tx (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .node_id               (cfg.node_id),
      .sched_hub_entry_valid (sched_hub_entry_valid),
      .sched_hub_entry       (sched_hub_entry),
      .hub_sched_entry_ready (hub_sched_entry_ready),
      .credit_hub_entry_valid(credit_hub_entry_valid),
      .credit_hub_entry      (credit_hub_entry),
      .hub_credit_entry_ready(hub_credit_entry_ready),
      .session_hub_entry_valid(session_hub_entry_valid),
      .session_hub_entry     (session_hub_entry),
      .hub_session_entry_ready(hub_session_entry_ready),
      .spray_hub_cut_valid   (spray_hub_cut_valid),
      .spray_hub_cut         (spray_hub_cut),
      .session_open          (session_open),
      .link_state            (link_state),
      .link_reachable        (link_reachable),
      .tx_entry_ready        (link_entry_ready),
      .tx_entry_valid        (hub_link_entry_valid),
      .tx_entry              (hub_link_entry),
      .event_no_plane        (entry_tx_no_plane),
      .event_cut_drop        (entry_tx_cut_drop)
  );

  // ---------------------------------------------------------------------------
  // Sessions with the peer FIs
  // ---------------------------------------------------------------------------
  logic                                  session_credit_flush_valid;
  logic [FI_ID_WIDTH-1:0]                session_credit_flush_source;
  logic                                  credit_flush_ready;
  logic                                  session_egress_flush_valid;
  logic [FI_ID_WIDTH-1:0]                session_egress_flush_source;
  logic                                  egress_session_flush_ready;
  logic [NUM_FI-1:0]                     session_egress_source_open;
  logic [NUM_PLANES-1:0]                 cell_arrival_valid;
  logic [NUM_PLANES-1:0][FI_ID_WIDTH-1:0] cell_arrival_source;
  logic [NUM_PLANES-1:0]                 cell_end_valid;
  logic                                  session_quiet_drop;
  logic                                  session_flush_event;

  // Only the source and the type of an arriving header are read
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t [NUM_PLANES-1:0]         arrival_header;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data cells by source and their checks, for the quiet drop count
  always_comb begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      arrival_header[plane] = cell_header_t'(link_rx_beat[plane].data[$bits(cell_header_t)-1:0]);
      cell_arrival_valid[plane] = link_rx_beat_valid[plane] && link_rx_beat[plane].sop &&
          arrival_header[plane].cell_type inside {CELL_UNICAST, CELL_MCAST};
      cell_arrival_source[plane] = arrival_header[plane].src_fi;
      cell_end_valid[plane] = link_rx_beat_valid[plane] && link_rx_beat[plane].eop;
    end
  end

  ats_fi_session #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_session (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .node_id                    (cfg.node_id),
      .quiet_time                 (cfg.quiet_time),
      .refresh_interval           (cfg.refresh_interval),
      .link_state                 (link_state),
      .link_reachable             (link_reachable),
      .link_hold                  (session_link_hold),
      .hub_session_entry_valid    (hub_session_entry_valid),
      .hub_session_entry_source   (hub_session_entry_source),
      .hub_session_entry_ack      (hub_session_entry_ack),
      .hub_session_entry_up       (hub_session_entry_up),
      .hub_session_other_valid    (hub_session_other_valid),
      .hub_session_other_source   (hub_session_other_source),
      .session_hub_entry_valid    (session_hub_entry_valid),
      .session_hub_entry          (session_hub_entry),
      .hub_session_entry_ready    (hub_session_entry_ready),
      .session_open               (session_open),
      .session_credit_flush_valid (session_credit_flush_valid),
      .session_credit_flush_source(session_credit_flush_source),
      .credit_session_flush_ready (credit_flush_ready),
      .session_sched_flush_valid  (session_sched_flush_valid),
      .session_sched_flush_dest   (session_sched_flush_dest),
      .sched_session_flush_ready  (sched_session_flush_ready),
      .session_egress_flush_valid (session_egress_flush_valid),
      .session_egress_flush_source(session_egress_flush_source),
      .egress_session_flush_ready (egress_session_flush_ready),
      .cell_arrival_valid         (cell_arrival_valid),
      .cell_arrival_source        (cell_arrival_source),
      .cell_end_valid             (cell_end_valid),
      .cell_end_good              (link_rx_cell_good),
      .quiet_drop                 (session_quiet_drop),
      .flush_event                (session_flush_event)
  );

  assign session_egress_source_open = session_open;


  // ---------------------------------------------------------------------------
  // Egress and credit scheduler
  // ---------------------------------------------------------------------------
  logic                                         egress_credit_end_valid;
  credit_end_t                                  egress_credit_end;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] egress_credit_held;
  logic                                         credit_reseq_status_valid;
  source_status_t                               credit_reseq_status;
  logic                                         credit_reseq_discard_valid;
  source_discard_t                              credit_reseq_discard;
  logic                                         egress_init_done;
  fi_egress_events_t                            egress_events;
  fi_class_stat_t                               egress_class_events;
  // The session unit is not built, so no flush is asked for and every source
  // is open
  logic                                         credit_init_done;
  logic                                         credit_entry_dropped;
  logic                                         credit_conservation_error;

  ats_fi_egress #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_egress (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .frame                     (frame),
      .cfg                       (cfg),
      .link_egress_beat_valid    (link_rx_beat_valid),
      .link_egress_beat          (link_rx_beat),
      .link_egress_cell_good     (link_rx_cell_good),
      .link_egress_up            (link_up),
      .fi_host_tvalid            (fi_host_tvalid),
      .fi_host_tready            (fi_host_tready),
      .fi_host_tdata             (fi_host_tdata),
      .fi_host_tkeep             (fi_host_tkeep),
      .fi_host_tlast             (fi_host_tlast),
      .fi_host_tuser             (fi_host_tuser),
      .egress_credit_end_valid   (egress_credit_end_valid),
      .egress_credit_end         (egress_credit_end),
      .egress_credit_held        (egress_credit_held),
      .credit_reseq_status_valid (credit_reseq_status_valid),
      .credit_reseq_status       (credit_reseq_status),
      .credit_reseq_discard_valid(credit_reseq_discard_valid),
      .credit_reseq_discard      (credit_reseq_discard),
      .hub_egress_cut_valid      (hub_egress_cut_valid),
      .hub_egress_cut            (hub_egress_cut),
      .egress_link_paused        (egress_link_paused),
      .session_egress_flush_valid (session_egress_flush_valid),
      .session_egress_flush_source(session_egress_flush_source),
      .egress_session_flush_ready (egress_session_flush_ready),
      .session_egress_source_open (session_egress_source_open),
      .init_done                 (egress_init_done),
      .events                    (egress_events),
      .class_events              (egress_class_events)
  );

  ats_fi_credit_sched #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_credit_sched (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .cfg                       (cfg),
      .link_up                   (link_up),
      .hub_credit_entry_valid    (hub_credit_entry_valid),
      .hub_credit_entry          (hub_credit_entry),
      .egress_credit_end_valid   (egress_credit_end_valid),
      .egress_credit_end         (egress_credit_end),
      .egress_credit_occupancy   (egress_credit_held),
      .credit_hub_entry_valid    (credit_hub_entry_valid),
      .credit_hub_entry          (credit_hub_entry),
      .credit_hub_entry_ready    (hub_credit_entry_ready),
      .credit_reseq_status_valid (credit_reseq_status_valid),
      .credit_reseq_status       (credit_reseq_status),
      .credit_reseq_discard_valid(credit_reseq_discard_valid),
      .credit_reseq_discard      (credit_reseq_discard),
      .table_req_valid           (csr_table_req_valid),
      .table_req                 (csr_table_req),
      .table_req_ready           (csr_table_req_ready),
      .table_rsp_valid           (table_csr_rsp_valid),
      .table_rsp                 (table_csr_rsp),
      .flush_valid               (session_credit_flush_valid),
      .flush_source              (session_credit_flush_source),
      .flush_ready               (credit_flush_ready),
      .init_done                 (credit_init_done),
      .entry_dropped             (credit_entry_dropped),
      .conservation_error        (credit_conservation_error)
  );

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  assign chip_init_done = bm_packer_init_done && packer_init_done && egress_init_done
                          && credit_init_done && csr_init_done;

  // VOQ events: splices, dequeues, and the cells of dropped packets
  always_comb begin
    voq_stat               = '0;
    voq_stat.enqueue_valid = bm_sched_seg_valid;
    voq_stat.enqueue_queue = csr_queue_index(bm_sched_seg.voq);
    voq_stat.enqueue_cells = bm_sched_seg.cells;
    voq_stat.dequeue_valid = bm_sched_deq_valid;
    voq_stat.dequeue_queue = csr_queue_index(bm_sched_deq.voq);
    voq_stat.drop_valid    = packer_voq_drop.valid;
    voq_stat.drop_queue    = (packer_voq_drop.queue_index >= FI_QUEUE_WIDTH'(NUM_FI * NUM_CLASSES)) ?
        FI_QUEUE_WIDTH'(NUM_UNICAST_VOQS) + FI_QUEUE_WIDTH'(packer_voq_drop.queue_index[CLASS_WIDTH-1:0]) :
        packer_voq_drop.queue_index;
    voq_stat.drop_cells    = packer_voq_drop.cells;
  end

  // Host port events
  always_comb begin
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      host_stat[port]             = '0;
      host_stat[port].in_beat     = host_fi_tvalid[port] && host_fi_tready[port];
      host_stat[port].in_last     = host_fi_tlast[port];
      host_stat[port].in_bytes    = keep_bytes(host_fi_tkeep[port]);
      host_stat[port].out_beat    = fi_host_tvalid[port] && fi_host_tready[port];
      host_stat[port].out_last    = fi_host_tlast[port];
      host_stat[port].out_bytes   = keep_bytes(fi_host_tkeep[port]);
      host_stat[port].out_class   = fi_host_tuser[port].traffic_class;
      host_stat[port].drop        = packer_drop[port];
      host_stat[port].drop_reason = packer_drop_reason[port];
    end
  end

  // Class events of the egress
  assign class_stat = egress_class_events;

  always_comb begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      plane_stat[plane].entry_overflow = entry_rx_overflow[plane];
    end
  end

  // A discard number outside the window drops its entry, counted with the
  // credit scheduler's entry drops. It waits in a count of up to three for a
  // cycle without one of those.
  logic [1:0] discard_drops_q;
  logic       discard_drop_out;

  assign discard_drop_out = discard_drops_q != '0 && !credit_entry_dropped;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      discard_drops_q <= '0;
    end else begin
      if (egress_events.discard_outside != discard_drop_out) begin
        discard_drops_q <= egress_events.discard_outside ?
            ((discard_drops_q == '1) ? discard_drops_q : discard_drops_q + 1'b1) :
            discard_drops_q - 1'b1;
      end
    end
  end

  assign chip_stat = '{
          entry_no_plane: entry_tx_no_plane || entry_tx_cut_drop,
          credit_entry_dropped: credit_entry_dropped || discard_drop_out,
          grant_dropped: sched_grant_dropped
      };

  // Error events
  always_comb begin
    error_events                    = '0;
    error_events.plane_queue_over   = spray_queue_over;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      error_events.crc_limit = error_events.crc_limit || link_events[plane].crc_limit;
    end
    error_events.credit_violation   = credit_conservation_error;
    error_events.loss_declared      = egress_events.loss_declared;
    error_events.quiet_drop         = session_quiet_drop || egress_events.quiet_drop;
    error_events.reassembly_timeout = egress_events.mcast_timeout;
    error_events.mcast_room_drop    = egress_events.mcast_room_drop;
  end

  // Statistics not yet mapped to registers
  logic unused_stats;
  assign unused_stats = ^{csr_pe_cfg_unused, csr_table_wdata_hi, packer_spare_count, bm_class_count,
                          bm_free_count, bm_queued_count, bm_in_read_count, bm_held_count,
                          bm_queue_count, link_peer, entry_rx_foreign, entry_rx_session_drop,
                          session_flush_event, egress_events};

endmodule
