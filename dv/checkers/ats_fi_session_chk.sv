// FI session checker

module ats_fi_session_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input session_state_e [     NUM_FI-1:0] state,
    input logic           [     NUM_FI-1:0] session_open,
    input logic           [     NUM_FI-1:0] flush_pending,
    input logic                             link_hold,
    input logic                             session_hub_entry_valid,
    input ctrl_entry_t                      session_hub_entry,
    input logic                             session_credit_flush_valid,
    input logic           [FI_ID_WIDTH-1:0] session_credit_flush_source,
    input logic                             session_egress_flush_valid,
    input logic           [FI_ID_WIDTH-1:0] session_egress_flush_source,
    input logic                             session_sched_flush_valid,
    input logic           [FI_ID_WIDTH-1:0] session_sched_flush_dest
);

  logic [MAX_FI-1:0] open_padded;
  logic [MAX_FI-1:0] pending_padded;

  assign open_padded = MAX_FI'(session_open);
  assign pending_padded = MAX_FI'(flush_pending);

  // A session comes UP only from SYNC, and leaves UP only for QUIET
  for (genvar peer = 0; peer < NUM_FI; peer++) begin : g_peer
    a_up_from_sync :
    assert property (@(posedge clk) disable iff (!rst_n) state[peer] == SESSION_UP && $past(
        state[peer]
    ) != SESSION_UP |-> $past(
        state[peer]
    ) == SESSION_SYNC)
    else $error("fi_session: peer %0d UP without SYNC", peer);

    a_down_to_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) state[peer] != SESSION_UP && $past(
        state[peer]
    ) == SESSION_UP |-> state[peer] == SESSION_QUIET && flush_pending[peer])
    else $error("fi_session: peer %0d left UP without a flush", peer);

    a_quiet_while_flushing :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_pending[peer] |-> state[peer] == SESSION_QUIET)
    else $error("fi_session: peer %0d left QUIET before its flush was taken", peer);

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[peer] inside {SESSION_QUIET, SESSION_SYNC, SESSION_UP})
    else $error("fi_session: peer %0d in no state", peer);
  end

  // Flushes only for a peer that is quiet and waiting for them
  a_credit_flush_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_credit_flush_valid |-> !open_padded[session_credit_flush_source] &&
      pending_padded[session_credit_flush_source])
  else $error("fi_session: credit flush of peer %0d not waiting", session_credit_flush_source);

  a_egress_flush_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_egress_flush_valid |-> !open_padded[session_egress_flush_source] &&
      pending_padded[session_egress_flush_source])
  else $error("fi_session: egress flush of peer %0d not waiting", session_egress_flush_source);

  a_sched_flush_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_sched_flush_valid |-> !open_padded[session_sched_flush_dest] &&
      pending_padded[session_sched_flush_dest])
  else $error("fi_session: scheduler flush of peer %0d not waiting", session_sched_flush_dest);

  // The egress takes a flush before the credit scheduler is asked
  a_egress_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(session_credit_flush_valid && session_egress_flush_valid))
  else $error("fi_session: credit flush raised while the egress flush waits");

  // Session entries are STATUS entries for class 0 with SYNC, to a peer not QUIET
  a_entry_form :
  assert property (@(posedge clk) disable iff (!rst_n) session_hub_entry_valid |-> session_entry(
      session_hub_entry
  ))
  else $error("fi_session: malformed session entry");

  // UP is set on answers only, which carry ACK
  a_answer_form :
  assert property (@(posedge clk) disable iff (!rst_n) session_hub_entry_valid &&
      session_hub_entry.body[ENTRY_FLAGS_LSB+2] |-> session_hub_entry.body[ENTRY_FLAGS_LSB+1])
  else $error("fi_session: session entry with UP and no ACK");

  // The hold-down ends once and never returns before a reset
  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_hold) |-> !link_hold)
  else $error("fi_session: link hold raised again");

  a_open_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        session_open,
        link_hold,
        session_hub_entry_valid,
        session_credit_flush_valid,
        session_egress_flush_valid,
        session_sched_flush_valid
      }
  ))
  else $error("fi_session: unknown control output");

endmodule
