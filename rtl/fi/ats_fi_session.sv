// FI session with every peer FI

module ats_fi_session
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int HOLD_CYCLES = 2 * QUIET_TIME_RESET_VALUE
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [FI_ID_WIDTH-1:0]                  node_id,
    // The tick is a sixteenth of the quiet time
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [TIMER_WIDTH-1:0]                  quiet_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [TIMER_WIDTH-1:0]                  refresh_interval,
    // plane links
    input  link_state_e [ NUM_PLANES-1:0]                  link_state,
    input  logic        [ NUM_PLANES-1:0][     MAX_FI-1:0] link_reachable,
    output logic                                           link_hold,
    // entries taken by the hub
    input  logic                                           hub_session_entry_valid,
    input  logic        [FI_ID_WIDTH-1:0]                  hub_session_entry_source,
    input  logic                                           hub_session_entry_ack,
    input  logic                                           hub_session_entry_up,
    input  logic        [            1:0]                  hub_session_other_valid,
    input  logic        [            1:0][FI_ID_WIDTH-1:0] hub_session_other_source,
    // session entries to send
    output logic                                           session_hub_entry_valid,
    output ctrl_entry_t                                    session_hub_entry,
    input  logic                                           hub_session_entry_ready,
    // peers whose session is UP
    output logic        [     NUM_FI-1:0]                  session_open,
    // flushes
    output logic                                           session_credit_flush_valid,
    output logic        [FI_ID_WIDTH-1:0]                  session_credit_flush_source,
    input  logic                                           credit_session_flush_ready,
    output logic                                           session_sched_flush_valid,
    output logic        [FI_ID_WIDTH-1:0]                  session_sched_flush_dest,
    input  logic                                           sched_session_flush_ready,
    output logic                                           session_egress_flush_valid,
    output logic        [FI_ID_WIDTH-1:0]                  session_egress_flush_source,
    input  logic                                           egress_session_flush_ready,
    // data cells arriving on each plane, by source, and their checks
    input  logic        [ NUM_PLANES-1:0]                  cell_arrival_valid,
    input  logic        [ NUM_PLANES-1:0][FI_ID_WIDTH-1:0] cell_arrival_source,
    input  logic        [ NUM_PLANES-1:0]                  cell_end_valid,
    input  logic        [ NUM_PLANES-1:0]                  cell_end_good,
    output logic                                           quiet_drop,
    output logic                                           flush_event
);

  localparam int PEER_WIDTH = $clog2(NUM_FI);
  localparam int TICK_COUNT_WIDTH = 5;
  // Timers count ticks of QUIET_TIME / 16 + 1 cycles. A timer started between
  // two ticks waits one tick more than its length, so it never ends early.
  localparam logic [TICK_COUNT_WIDTH-1:0] QUIET_TICKS = 5'd17;
  localparam logic [TICK_COUNT_WIDTH-1:0] SETTLE_TICKS = 5'd9;
  localparam logic [TICK_COUNT_WIDTH-1:0] RECLAIM_TICKS = 5'd17;
  localparam int HOLD_WIDTH = $clog2(HOLD_CYCLES + 1);

  if (NUM_FI < 2 || NUM_FI > MAX_FI || (NUM_FI & (NUM_FI - 1)) != 0) begin : gen_fi_check
    $error("ats_fi_session needs NUM_FI a power of two from 2 to 64");
  end

  // ---------------------------------------------------------------------------
  // Link hold-down after reset
  // ---------------------------------------------------------------------------
  logic [HOLD_WIDTH-1:0] hold_count_q;
  logic                  hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
      hold_q       <= 1'b1;
    end else if (hold_q) begin
      hold_count_q <= hold_count_q + 1'b1;
      if (hold_count_q == HOLD_WIDTH'(HOLD_CYCLES - 1)) hold_q <= 1'b0;
    end
  end

  assign link_hold = hold_q;

  // ---------------------------------------------------------------------------
  // Tick and refresh timers
  // ---------------------------------------------------------------------------
  logic [TIMER_WIDTH-1:0] tick_count_q;
  logic                   tick_q;
  logic [TIMER_WIDTH-1:0] refresh_count_q;
  logic                   refresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q    <= '0;
      tick_q          <= 1'b0;
      refresh_count_q <= '0;
      refresh_q       <= 1'b0;
    end else begin
      tick_q <= tick_count_q >= {4'd0, quiet_time[TIMER_WIDTH-1:4]};
      if (tick_count_q >= {4'd0, quiet_time[TIMER_WIDTH-1:4]}) tick_count_q <= '0;
      else tick_count_q <= tick_count_q + 1'b1;

      refresh_q <= refresh_count_q >= refresh_interval;
      if (refresh_count_q >= refresh_interval) refresh_count_q <= '0;
      else refresh_count_q <= refresh_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Registered inputs
  // ---------------------------------------------------------------------------
  logic                                    entry_valid_q;
  logic [FI_ID_WIDTH-1:0]                  entry_source_q;
  logic                                    entry_ack_q;
  logic                                    entry_answer_q;
  logic [            1:0]                  other_valid_q;
  logic [            1:0][FI_ID_WIDTH-1:0] other_source_q;
  logic [     NUM_FI-1:0]                  reachable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      other_valid_q <= '0;
      reachable_q   <= '0;
    end else begin
      entry_valid_q <= hub_session_entry_valid && 32'(hub_session_entry_source) < NUM_FI;
      for (int i = 0; i < 2; i++) begin
        other_valid_q[i] <= hub_session_other_valid[i] && 32'(hub_session_other_source[i]) < NUM_FI;
      end
      // Reachable through a plane whose own link is UP and whose PE reaches the peer
      for (int peer = 0; peer < NUM_FI; peer++) begin
        logic any;
        any = 1'b0;
        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          any = any || (link_state[plane] == LINK_UP && link_reachable[plane][peer]);
        end
        reachable_q[peer] <= any;
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_source_q <= hub_session_entry_source;
    entry_ack_q    <= hub_session_entry_ack;
    entry_answer_q <= hub_session_entry_ack && hub_session_entry_up;
    other_source_q <= hub_session_other_source;
  end

  // ---------------------------------------------------------------------------
  // Per-peer state
  // ---------------------------------------------------------------------------
  session_state_e [NUM_FI-1:0]                       state_q;
  logic           [NUM_FI-1:0]                       got_sync_q;
  logic           [NUM_FI-1:0]                       settled_q;
  logic           [NUM_FI-1:0]                       due_q;
  logic           [NUM_FI-1:0]                       flush_pending_q;
  logic           [NUM_FI-1:0][TICK_COUNT_WIDTH-1:0] timer_q;
  logic           [NUM_FI-1:0][TICK_COUNT_WIDTH-1:0] reclaim_q;
  logic           [NUM_FI-1:0]                       flush_start;
  logic           [NUM_FI-1:0]                       flush_done;
  logic           [NUM_FI-1:0]                       due_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= {NUM_FI{SESSION_QUIET}};
      got_sync_q      <= '0;
      settled_q       <= '0;
      due_q           <= '0;
      flush_pending_q <= '0;
      timer_q         <= '0;
      reclaim_q       <= '0;
    end else begin
      for (int peer = 0; peer < NUM_FI; peer++) begin
        logic entry_hit;
        logic other_hit;
        entry_hit = entry_valid_q && entry_source_q == FI_ID_WIDTH'(peer);
        other_hit = (other_valid_q[0] && other_source_q[0] == FI_ID_WIDTH'(peer)) ||
            (other_valid_q[1] && other_source_q[1] == FI_ID_WIDTH'(peer));

        if (due_clear[peer]) due_q[peer] <= 1'b0;
        if (flush_done[peer]) flush_pending_q[peer] <= 1'b0;

        case (state_q[peer])
          SESSION_QUIET: begin
            // Count the quiet time once every unit has taken the flush
            if (!flush_pending_q[peer] && tick_q) begin
              timer_q[peer] <= timer_q[peer] + 1'b1;
              if (timer_q[peer] == QUIET_TICKS - 1'b1) begin
                state_q[peer]    <= SESSION_SYNC;
                got_sync_q[peer] <= 1'b0;
                due_q[peer]      <= 1'b1;
                timer_q[peer]    <= '0;
              end
            end
          end

          SESSION_SYNC: begin
            if (refresh_q) due_q[peer] <= 1'b1;
            if ((entry_hit && entry_ack_q) || (other_hit && got_sync_q[peer])) begin
              state_q[peer]   <= SESSION_UP;
              settled_q[peer] <= 1'b0;
              timer_q[peer]   <= '0;
              reclaim_q[peer] <= '0;
              // Answer the entry that brought the session up, unless it was
              // an answer itself
              due_q[peer]     <= entry_hit && entry_ack_q && !entry_answer_q;
            end else if (entry_hit) begin
              // Answer at once, so the peer sees ACK without waiting a refresh
              got_sync_q[peer] <= 1'b1;
              due_q[peer]      <= 1'b1;
            end
          end

          SESSION_UP: begin
            if (!settled_q[peer] && tick_q) begin
              timer_q[peer] <= timer_q[peer] + 1'b1;
              if (timer_q[peer] == SETTLE_TICKS - 1'b1) settled_q[peer] <= 1'b1;
            end
            if (reachable_q[peer]) reclaim_q[peer] <= '0;
            else if (tick_q) reclaim_q[peer] <= reclaim_q[peer] + 1'b1;

            // Answer every entry of the handshake, since a peer still in
            // SYNC may see nothing else from this FI. Answers are never
            // answered, so two UP sessions stay silent.
            if (entry_hit && entry_ack_q && !entry_answer_q) due_q[peer] <= 1'b1;

            if (flush_start[peer]) begin
              state_q[peer]         <= SESSION_QUIET;
              got_sync_q[peer]      <= 1'b0;
              due_q[peer]           <= 1'b0;
              timer_q[peer]         <= '0;
              flush_pending_q[peer] <= 1'b1;
            end
          end

          default: state_q[peer] <= SESSION_QUIET;
        endcase
      end
    end
  end

  // Flush triggers: a new session of the peer after the settle time, or the
  // peer unreachable for the reclaim time
  always_comb begin
    for (int peer = 0; peer < NUM_FI; peer++) begin
      logic entry_hit;
      entry_hit = entry_valid_q && entry_source_q == FI_ID_WIDTH'(peer);
      flush_start[peer] = state_q[peer] == SESSION_UP &&
          ((entry_hit && !entry_ack_q && settled_q[peer]) ||
           (!reachable_q[peer] && tick_q && reclaim_q[peer] == RECLAIM_TICKS - 1'b1));
    end
  end

  always_comb begin
    for (int peer = 0; peer < NUM_FI; peer++) session_open[peer] = state_q[peer] == SESSION_UP;
  end

  // ---------------------------------------------------------------------------
  // Flush sequencer: one peer at a time. The egress takes the flush before the
  // credit scheduler does, so no credit end of the old session reaches the
  // credit scheduler after it has released that credit.
  // ---------------------------------------------------------------------------
  logic [PEER_WIDTH-1:0] flush_scan_q;
  logic                  flush_busy_q;
  logic [PEER_WIDTH-1:0] flush_peer_q;
  logic                  egress_wait_q;
  logic                  sched_wait_q;
  logic                  credit_wait_q;
  logic                  flush_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_scan_q  <= '0;
      flush_busy_q  <= 1'b0;
      flush_peer_q  <= '0;
      egress_wait_q <= 1'b0;
      sched_wait_q  <= 1'b0;
      credit_wait_q <= 1'b0;
      flush_event_q <= 1'b0;
    end else begin
      flush_event_q <= 1'b0;
      if (!flush_busy_q) begin
        flush_scan_q <= flush_scan_q + 1'b1;
        if (flush_pending_q[flush_scan_q]) begin
          flush_busy_q  <= 1'b1;
          flush_peer_q  <= flush_scan_q;
          egress_wait_q <= 1'b1;
          sched_wait_q  <= 1'b1;
          flush_event_q <= 1'b1;
        end
      end else begin
        if (egress_wait_q && egress_session_flush_ready) begin
          egress_wait_q <= 1'b0;
          credit_wait_q <= 1'b1;
        end
        if (sched_wait_q && sched_session_flush_ready) sched_wait_q <= 1'b0;
        if (credit_wait_q && credit_session_flush_ready) credit_wait_q <= 1'b0;
        if (!egress_wait_q && !sched_wait_q && !credit_wait_q) flush_busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    flush_done = '0;
    flush_done[flush_peer_q] = flush_busy_q && !egress_wait_q && !sched_wait_q && !credit_wait_q;
  end

  assign session_egress_flush_valid  = egress_wait_q;
  assign session_egress_flush_source = FI_ID_WIDTH'(flush_peer_q);
  assign session_sched_flush_valid   = sched_wait_q;
  assign session_sched_flush_dest    = FI_ID_WIDTH'(flush_peer_q);
  assign session_credit_flush_valid  = credit_wait_q;
  assign session_credit_flush_source = FI_ID_WIDTH'(flush_peer_q);
  assign flush_event                 = flush_event_q;

  // ---------------------------------------------------------------------------
  // Session entries, one peer per cycle in turn
  // ---------------------------------------------------------------------------
  logic         [PEER_WIDTH-1:0] send_scan_q;
  logic                          send_valid_q;
  ctrl_entry_t                   send_entry_q;
  logic                          send_load;
  addr_entry_t                   send_body;
  entry_flags_t                  send_flags;

  assign send_load = (!send_valid_q || hub_session_entry_ready) && due_q[send_scan_q] &&
      state_q[send_scan_q] != SESSION_QUIET;

  always_comb begin
    due_clear = '0;
    due_clear[send_scan_q] = send_load;
  end

  always_comb begin
    send_flags              = '0;
    send_flags.sync         = 1'b1;
    send_flags.ack          = state_q[send_scan_q] == SESSION_UP || got_sync_q[send_scan_q];
    send_flags.up           = state_q[send_scan_q] == SESSION_UP;
    send_body               = '0;
    send_body.dst_fi        = FI_ID_WIDTH'(send_scan_q);
    send_body.src_fi        = node_id;
    send_body.traffic_class = '0;
    send_body.flags         = send_flags;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_scan_q  <= '0;
      send_valid_q <= 1'b0;
    end else begin
      if (send_valid_q && hub_session_entry_ready) send_valid_q <= 1'b0;
      if (send_load) send_valid_q <= 1'b1;
      if (!send_valid_q || hub_session_entry_ready) send_scan_q <= send_scan_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (send_load) begin
      send_entry_q.entry_type <= ENTRY_STATUS;
      send_entry_q.body       <= ENTRY_BODY_WIDTH'(send_body);
    end
  end

  assign session_hub_entry_valid = send_valid_q;
  assign session_hub_entry       = send_entry_q;

  // ---------------------------------------------------------------------------
  // Cells of a peer without a session are dropped by the egress
  // ---------------------------------------------------------------------------
  logic [NUM_PLANES-1:0]                  arrival_pending_q;
  logic [NUM_PLANES-1:0][FI_ID_WIDTH-1:0] arrival_source_q;
  logic                                   quiet_drop_q;

  // Keep each plane's source from beat 0 until the check at the last beat.
  // A corrupted header can name any source, so nothing counts before the
  // check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_pending_q <= '0;
      quiet_drop_q      <= 1'b0;
    end else begin
      quiet_drop_q <= 1'b0;
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (cell_arrival_valid[plane]) arrival_pending_q[plane] <= 1'b1;
        else if (cell_end_valid[plane]) arrival_pending_q[plane] <= 1'b0;
        if (cell_end_valid[plane] && cell_end_good[plane] && arrival_pending_q[plane] &&
            32'(arrival_source_q[plane]) < NUM_FI &&
            !session_open[PEER_WIDTH'(arrival_source_q[plane])])
          quiet_drop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (cell_arrival_valid[plane]) arrival_source_q[plane] <= cell_arrival_source[plane];
    end
  end

  assign quiet_drop = quiet_drop_q;

endmodule
