// FI reassembly and egress

module ats_fi_egress
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int EGRESS_CELLS = 4096
) (
    input logic    clk,
    input logic    rst_n,
    // The egress keeps no slot timing of its own
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t  frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input fi_cfg_t cfg,

    // Cell beats of every plane link, with the cell check on each last beat
    input logic       [NUM_PLANES-1:0] link_egress_beat_valid,
    input cell_beat_t [NUM_PLANES-1:0] link_egress_beat,
    input logic       [NUM_PLANES-1:0] link_egress_cell_good,
    input logic       [NUM_PLANES-1:0] link_egress_up,

    // Host ports
    output logic          [NUM_HOST_PORTS-1:0]                      fi_host_tvalid,
    input  logic          [NUM_HOST_PORTS-1:0]                      fi_host_tready,
    output logic          [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] fi_host_tdata,
    output logic          [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] fi_host_tkeep,
    output logic          [NUM_HOST_PORTS-1:0]                      fi_host_tlast,
    output host_tx_user_t [NUM_HOST_PORTS-1:0]                      fi_host_tuser,

    // Credit scheduler
    output logic                                                    egress_credit_end_valid,
    output credit_end_t                                             egress_credit_end,
    output logic            [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] egress_credit_held,
    input  logic                                                    credit_reseq_status_valid,
    input  source_status_t                                          credit_reseq_status,
    input  logic                                                    credit_reseq_discard_valid,
    input  source_discard_t                                         credit_reseq_discard,

    // Entry hub
    input  logic                                                    hub_egress_cut_valid,
    input  mcast_cut_t                                              hub_egress_cut,

    // Multicast pause toward every plane link
    output logic [NUM_CLASSES-1:0] egress_link_paused,

    // New session of a peer: flush of its flows, and the sources whose cells
    // are taken
    input  logic                   session_egress_flush_valid,
    input  logic [FI_ID_WIDTH-1:0] session_egress_flush_source,
    output logic                   egress_session_flush_ready,
    input  logic [     NUM_FI-1:0] session_egress_source_open,

    output logic              init_done,
    output fi_egress_events_t events,
    output fi_class_stat_t    class_events
);

  // -------------------------------------------------------------------------
  // Wiring
  // -------------------------------------------------------------------------
  logic                                                                     ready;
  logic                                                                     reseq_init_done;
  logic                                                                     reasm_init_done;

  logic                                                                     alloc_start;
  logic                                                                     alloc_valid;
  logic                                                                     alloc_spare_valid;
  logic            [ CELL_ID_WIDTH-1:0]                                     alloc_spare_cell;
  logic                                                                     alloc_ok;
  logic            [ CELL_ID_WIDTH-1:0]                                     alloc_cell;
  logic                                                                     mcast_full;
  logic            [BEATS_PER_CELL-1:0]                                     slice_wr_en;
  logic            [BEATS_PER_CELL-1:0][ CELL_ID_WIDTH-1:0]                 slice_wr_cell;
  logic            [BEATS_PER_CELL-1:0][    BEAT_WIDTH-1:0]                 slice_wr_data;
  logic                                                                     written_valid;
  reseq_cell_t                                                              written_cell;
  cell_meta_t                                                               written_meta;
  logic                                                                     write_end_valid;
  credit_end_t                                                              write_end;
  logic                                                                     cell_dropped;
  logic                                                                     quiet_drop;
  logic                                                                     mcast_room_drop;
  logic            [   CLASS_WIDTH-1:0]                                     mcast_room_class;
  logic                                                                     flush_active;
  logic            [   FI_ID_WIDTH-1:0]                                     flush_source;
  logic                                                                     discard_outside;
  logic                                                                     account_end_valid;
  credit_end_t                                                              account_end;

  logic                                                                     release_valid;
  logic                                                                     release_ready;
  reseq_release_t                                                           release_cell;
  logic                                                                     loss_valid;
  logic                                                                     loss_ready;
  credit_end_t                                                              loss;
  logic                                                                     loss_declared;
  // Stale drops are counted with the multicast drops of the resequencer
  logic                                                                     stale_drop;
  logic                                                                     epoch_drop;
  logic                                                                     mcast_timeout;

  logic                                                                     enqueue_valid;
  logic                                                                     enqueue_ready;
  egress_enqueue_t                                                          enqueue;
  logic                                                                     direct_free_valid;
  egress_free_t                                                             direct_free;
  logic            [               1:0]                                     chain_rd_en;
  logic            [               1:0][ CELL_ID_WIDTH-1:0]                 chain_rd_cell;
  logic            [               1:0][ CELL_ID_WIDTH-1:0]                 chain_rd_next;
  logic                                                                     mcast_open_add;
  logic            [   CLASS_WIDTH-1:0]                                     mcast_open_add_class;
  logic            [               5:0]                                     mcast_open_sub;
  logic            [   CLASS_WIDTH-1:0]                                     mcast_open_sub_class;
  logic                                                                     packet_discarded;

  logic            [NUM_HOST_PORTS-1:0][   NUM_CLASSES-1:0]                 nonempty;
  logic                                                                     dequeue_valid;
  logic            [   QUEUE_WIDTH-1:0]                                     dequeue_queue;
  logic                                                                     response_valid;
  logic            [    PORT_WIDTH-1:0]                                     response_port;
  desc_id_t                                                                 response_id;
  egress_desc_t                                                             response_desc;

  logic            [NUM_HOST_PORTS-1:0]                                     port_dequeue_valid;
  logic            [NUM_HOST_PORTS-1:0][   CLASS_WIDTH-1:0]                 port_dequeue_class;
  logic            [NUM_HOST_PORTS-1:0]                                     port_chain_rd_en;
  logic            [NUM_HOST_PORTS-1:0][ CELL_ID_WIDTH-1:0]                 port_chain_rd_cell;
  logic            [NUM_HOST_PORTS-1:0]                                     port_slot_free;
  logic            [NUM_HOST_PORTS-1:0][    SLOT_WIDTH-1:0]                 port_slot_next;
  logic            [NUM_HOST_PORTS-1:0]                                     port_visit_valid;
  egress_visit_t   [NUM_HOST_PORTS-1:0]                                     port_visit;
  logic            [NUM_HOST_PORTS-1:0]                                     port_granted;
  logic            [NUM_HOST_PORTS-1:0]                                     port_data_granted;
  egress_visit_t   [NUM_HOST_PORTS-1:0]                                     port_grant_visit;
  // Run completions are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [NUM_HOST_PORTS-1:0]                                     port_run_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NUM_HOST_PORTS-1:0]                                     port_packet_sent;
  logic            [NUM_HOST_PORTS-1:0]                                     port_gap_error;

  logic            [  READ_STREAMS-1:0]                                     tent_valid_q;
  logic            [  READ_STREAMS-1:0][    PORT_WIDTH-1:0]                 tent_port_q;
  egress_visit_t   [  READ_STREAMS-1:0]                                     tent_visit_q;
  logic            [  READ_STREAMS-1:0]                                     grant_valid;
  logic            [  READ_STREAMS-1:0][    SLOT_WIDTH-1:0]                 grant_slot;
  logic            [  READ_STREAMS-1:0][BEATS_PER_CELL-1:0]                 ret_valid;
  logic            [  READ_STREAMS-1:0][BEATS_PER_CELL-1:0][PORT_WIDTH-1:0] ret_port;
  logic            [  READ_STREAMS-1:0][BEATS_PER_CELL-1:0][SLOT_WIDTH-1:0] ret_slot;
  logic            [  READ_STREAMS-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] ret_data;
  logic            [    READ_STREAMS:0]                                     free_valid;
  egress_free_t    [    READ_STREAMS:0]                                     free_cell;

  // A cell is taken only once every RAM-backed structure is cleared
  assign ready = reseq_init_done && reasm_init_done;
  assign init_done = ready;

  // -------------------------------------------------------------------------
  // Cell write and resequencing
  // -------------------------------------------------------------------------
  ats_fi_egress_write #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .node_id               (cfg.node_id),
      .ready                 (ready),
      .source_open           (session_egress_source_open),
      .flush_active          (flush_active),
      .flush_source          (flush_source),
      .link_egress_beat_valid(link_egress_beat_valid),
      .link_egress_beat      (link_egress_beat),
      .link_egress_cell_good (link_egress_cell_good),
      .alloc_start           (alloc_start),
      .alloc_valid           (alloc_valid),
      .alloc_spare_valid     (alloc_spare_valid),
      .alloc_spare_cell      (alloc_spare_cell),
      .alloc_ok              (alloc_ok),
      .alloc_cell            (alloc_cell),
      .mcast_full            (mcast_full),
      .slice_wr_en           (slice_wr_en),
      .slice_wr_cell         (slice_wr_cell),
      .slice_wr_data         (slice_wr_data),
      .written_valid         (written_valid),
      .written_cell          (written_cell),
      .written_meta          (written_meta),
      .credit_end_valid      (write_end_valid),
      .credit_end            (write_end),
      .cell_dropped          (cell_dropped),
      .quiet_drop            (quiet_drop),
      .mcast_room_drop       (mcast_room_drop),
      .mcast_room_class      (mcast_room_class)
  );

  ats_fi_reseq #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_reseq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .plane_up                  (link_egress_up),
      .egress_reseq_cell_valid   (written_valid),
      .egress_reseq_cell         (written_cell),
      .reseq_egress_release_valid(release_valid),
      .reseq_egress_release_ready(release_ready),
      .reseq_egress_release      (release_cell),
      .reseq_egress_loss_valid   (loss_valid),
      .reseq_egress_loss_ready   (loss_ready),
      .reseq_egress_loss         (loss),
      .credit_reseq_status_valid (credit_reseq_status_valid),
      .credit_reseq_status       (credit_reseq_status),
      .credit_reseq_discard_valid(credit_reseq_discard_valid),
      .credit_reseq_discard      (credit_reseq_discard),
      .hub_reseq_cut_valid       (hub_egress_cut_valid),
      .hub_reseq_cut             (hub_egress_cut),
      .flush_valid               (session_egress_flush_valid),
      .flush_source              (session_egress_flush_source),
      .flush_ready               (egress_session_flush_ready),
      .flush_active              (flush_active),
      .flush_active_source       (flush_source),
      .init_done                 (reseq_init_done),
      .discard_outside           (discard_outside),
      .loss_declared             (loss_declared),
      .stale_drop                (stale_drop),
      .epoch_drop                (epoch_drop),
      .mcast_timeout             (mcast_timeout)
  );

  // -------------------------------------------------------------------------
  // Buffer, allocation and reads
  // -------------------------------------------------------------------------
  ats_fi_egress_alloc #(
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_start      (alloc_start),
      .alloc_valid      (alloc_valid),
      .alloc_spare_valid(alloc_spare_valid),
      .alloc_spare_cell (alloc_spare_cell),
      .alloc_ok         (alloc_ok),
      .alloc_cell       (alloc_cell),
      .tent_valid_q     (tent_valid_q),
      .tent_visit_q     (tent_visit_q),
      .grant_valid      (grant_valid),
      .direct_free_valid(direct_free_valid),
      .direct_free      (direct_free),
      .free_valid       (free_valid),
      .free_cell        (free_cell)
  );

  ats_fi_egress_read_arb u_read_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (port_visit_valid),
      .req_visit   (port_visit),
      .tent_valid_q(tent_valid_q),
      .tent_port_q (tent_port_q),
      .tent_visit_q(tent_visit_q)
  );

  always_comb begin
    port_granted      = '0;
    port_data_granted = '0;
    port_grant_visit  = '0;
    grant_slot        = '0;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      grant_slot[stream] = port_slot_next[tent_port_q[stream]];
      if (grant_valid[stream]) begin
        port_granted[tent_port_q[stream]]      = 1'b1;
        port_data_granted[tent_port_q[stream]] = tent_visit_q[stream].data;
        port_grant_visit[tent_port_q[stream]]  = tent_visit_q[stream];
      end
    end
  end

  ats_fi_egress_buffer #(
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_wr_en  (slice_wr_en),
      .slice_wr_cell(slice_wr_cell),
      .slice_wr_data(slice_wr_data),
      .grant_valid  (grant_valid),
      .grant_port   (tent_port_q),
      .grant_slot   (grant_slot),
      .grant_visit  (tent_visit_q),
      .ret_valid    (ret_valid),
      .ret_port     (ret_port),
      .ret_slot     (ret_slot),
      .ret_data     (ret_data)
  );

  // -------------------------------------------------------------------------
  // Reassembly and queues
  // -------------------------------------------------------------------------
  ats_fi_egress_reasm #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_reasm (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_map        (cfg.port_map),
      .init_done       (reasm_init_done),
      .meta_wr_en      (written_valid),
      .meta_wr_cell    (written_cell.cell_id),
      .meta_wr_data    (written_meta),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_cell    (release_cell),
      .enqueue_valid   (enqueue_valid),
      .enqueue_ready   (enqueue_ready),
      .enqueue         (enqueue),
      .free_valid      (direct_free_valid),
      .free_ready      (1'b1),
      .free_cell       (direct_free),
      .chain_rd_en     (chain_rd_en),
      .chain_rd_cell   (chain_rd_cell),
      .chain_rd_next   (chain_rd_next),
      .mcast_open_add  (mcast_open_add),
      .mcast_open_add_class(mcast_open_add_class),
      .mcast_open_sub  (mcast_open_sub),
      .mcast_open_sub_class(mcast_open_sub_class),
      .packet_discarded(packet_discarded)
  );

  ats_fi_egress_queue #(
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enqueue_valid (enqueue_valid),
      .enqueue_ready (enqueue_ready),
      .enqueue       (enqueue),
      .nonempty      (nonempty),
      .dequeue_valid (dequeue_valid),
      .dequeue_queue (dequeue_queue),
      .response_valid(response_valid),
      .response_port (response_port),
      .response_id   (response_id),
      .response_desc (response_desc)
  );

  // -------------------------------------------------------------------------
  // Host ports. Port p dequeues in cycles p mod 4 and reads the chain copy of
  // its pair in cycles p mod 2.
  // -------------------------------------------------------------------------
  logic [PORT_WIDTH-1:0] phase_q;

  // The phase counter runs on every cycle, so it has no enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Register each port's dequeue before the queues, which keeps the class
  // choice and the head update in separate cycles. A port asks again only
  // after its answer, so the queue it chose cannot empty in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue_valid <= 1'b0;
      dequeue_queue <= '0;
    end else begin
      if (port_dequeue_valid[phase_q] || dequeue_valid) dequeue_valid <= port_dequeue_valid[phase_q];
      if (port_dequeue_valid[phase_q]) dequeue_queue <= {phase_q, port_dequeue_class[phase_q]};
    end
  end

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      chain_rd_en[copy]   = port_chain_rd_en[{copy[0], phase_q[0]}];
      chain_rd_cell[copy] = port_chain_rd_cell[{copy[0], phase_q[0]}];
    end
  end

  for (genvar port = 0; port < NUM_HOST_PORTS; port++) begin : gen_port
    ats_fi_egress_walk u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .egress_weight (cfg.egress_weight),
        .nonempty      (nonempty[port]),
        .dequeue_slot  (phase_q == PORT_WIDTH'(port)),
        .dequeue_valid (port_dequeue_valid[port]),
        .dequeue_class (port_dequeue_class[port]),
        .response_valid(response_valid && response_port == PORT_WIDTH'(port)),
        .response_id   (response_id),
        .response_desc (response_desc),
        .chain_slot    (phase_q[0] == 1'(port % 2)),
        .chain_rd_en   (port_chain_rd_en[port]),
        .chain_rd_cell (port_chain_rd_cell[port]),
        .chain_rd_next (chain_rd_next[port/2]),
        .slot_free     (port_slot_free[port]),
        .visit_valid   (port_visit_valid[port]),
        .visit         (port_visit[port]),
        .visit_granted (port_granted[port]),
        .run_done      (port_run_done[port])
    );

    ats_fi_egress_pack #(
        .PORT(port)
    ) u_pack (
        .clk        (clk),
        .rst_n      (rst_n),
        .grant_valid(port_data_granted[port]),
        .grant_visit(port_grant_visit[port]),
        .slot_free  (port_slot_free[port]),
        .slot_next  (port_slot_next[port]),
        .ret_valid  (ret_valid),
        .ret_port   (ret_port),
        .ret_slot   (ret_slot),
        .ret_data   (ret_data),
        .tvalid     (fi_host_tvalid[port]),
        .tready     (fi_host_tready[port]),
        .tdata      (fi_host_tdata[port]),
        .tkeep      (fi_host_tkeep[port]),
        .tlast      (fi_host_tlast[port]),
        .tuser      (fi_host_tuser[port]),
        .packet_sent(port_packet_sent[port]),
        .gap_error  (port_gap_error[port])
    );
  end

  // -------------------------------------------------------------------------
  // Counters, pause and credit ends
  // -------------------------------------------------------------------------
  ats_fi_egress_account #(
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_account (
      .clk             (clk),
      .rst_n           (rst_n),
      .pause_threshold (cfg.mcast_pause_threshold),
      .resume_threshold(cfg.mcast_resume_threshold),
      .total_pause_threshold(cfg.mcast_total_pause_threshold),
      .total_resume_threshold(cfg.mcast_total_resume_threshold),
      .total_limit     (cfg.total_limit),
      .written_valid_in(written_valid),
      .written_mcast_in(written_cell.mcast),
      .written_class_in(written_cell.traffic_class),
      .free_valid_in   (free_valid),
      .free_cell_in    (free_cell),
      .mcast_open_add_in(mcast_open_add),
      .mcast_open_add_class_in(mcast_open_add_class),
      .mcast_open_sub_in(mcast_open_sub),
      .mcast_open_sub_class_in(mcast_open_sub_class),
      .write_end_valid_in(write_end_valid),
      .write_end_in    (write_end),
      .loss_valid      (loss_valid),
      .loss_ready      (loss_ready),
      .loss            (loss),
      .credit_end_valid(account_end_valid),
      .credit_end      (account_end),
      .unicast_held    (egress_credit_held),
      .mcast_full      (mcast_full),
      .paused          (egress_link_paused)
  );

  // No credit end leaves for a source that is closed or being flushed, so
  // none leaves for a cell of an old session
  always_comb begin
    logic blocked;
    blocked = flush_active && account_end.src_fi == flush_source;
    for (int source = 0; source < NUM_FI; source++) begin
      if (account_end.src_fi == FI_ID_WIDTH'(source) && !session_egress_source_open[source]) begin
        blocked = 1'b1;
      end
    end
    egress_credit_end_valid = account_end_valid && !blocked;
    egress_credit_end = account_end;
  end

  // -------------------------------------------------------------------------
  // Statistics events
  // -------------------------------------------------------------------------
  logic                   [NUM_CLASSES-1:0][1:0] delivered_q;
  logic                   [NUM_CLASSES-1:0]      discarded_q;
  logic                   [NUM_CLASSES-1:0]      lost_q;
  logic                   [NUM_CLASSES-1:0]      room_drop_q;
  logic                   [NUM_CLASSES-1:0][1:0] delivered;

  // Count a cell as delivered when a host port's read frees it
  always_comb begin
    delivered = '0;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (free_valid[stream] && tent_visit_q[stream].data) begin
        delivered[tent_visit_q[stream].user.traffic_class] =
            delivered[tent_visit_q[stream].user.traffic_class] + 1'b1;
      end
    end
  end

  // Register the class events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
      discarded_q <= '0;
      lost_q      <= '0;
      room_drop_q <= '0;
    end else begin
      delivered_q <= delivered;
      discarded_q <= packet_discarded ? NUM_CLASSES'(1) << mcast_open_sub_class : '0;
      lost_q      <= (loss_valid && loss_ready) ? NUM_CLASSES'(1) << loss.traffic_class : '0;
      room_drop_q <= mcast_room_drop ? NUM_CLASSES'(1) << mcast_room_class : '0;
    end
  end

  assign class_events = '{
          cell_delivered: delivered_q,
          paused: egress_link_paused,
          packet_discarded: discarded_q,
          loss_declared: lost_q,
          mcast_dropped: room_drop_q
      };

  assign events = '{
          cell_written: written_valid,
          cell_dropped: cell_dropped,
          mcast_dropped: epoch_drop || stale_drop,
          packet_sent: port_packet_sent,
          packet_discarded: packet_discarded,
          loss_declared: loss_declared,
          mcast_timeout: mcast_timeout,
          gap_error: port_gap_error != '0,
          quiet_drop: quiet_drop,
          mcast_room_drop: mcast_room_drop,
          discard_outside: discard_outside
      };

endmodule
