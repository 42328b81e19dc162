// FI entry hub receive checker

module ats_fi_entry_rx_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [FI_ID_WIDTH-1:0] node_id,
    input logic        [ NUM_PLANES-1:0] rx_entry_valid,
    input logic                          hub_sched_entry_valid,
    input ctrl_entry_t                   hub_sched_entry,
    input logic                          hub_credit_entry_valid,
    input ctrl_entry_t                   hub_credit_entry,
    input logic        [     NUM_FI-1:0] session_open,
    input logic        [            1:0] event_session_drop,
    input logic        [ NUM_PLANES-1:0] event_foreign,
    input logic        [ NUM_PLANES-1:0] event_overflow
);

  localparam int unsigned DST_FI_LSB = ENTRY_BODY_WIDTH - FI_ID_WIDTH;
  localparam int unsigned SRC_FI_LSB = DST_FI_LSB - FI_ID_WIDTH;

  logic [MAX_FI-1:0] open_q;
  logic [FI_ID_WIDTH-1:0] sched_source;
  logic [FI_ID_WIDTH-1:0] credit_source;

  always_ff @(posedge clk) open_q <= MAX_FI'(session_open);
  assign sched_source  = hub_sched_entry.body[SRC_FI_LSB+:FI_ID_WIDTH];
  assign credit_source = hub_credit_entry.body[SRC_FI_LSB+:FI_ID_WIDTH];

  // Entries pass only from a peer whose session was UP when they were filtered,
  // and never with the SYNC or ACK flag
  a_sched_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      hub_sched_entry_valid |-> open_q[sched_source] &&
      hub_sched_entry.body[ENTRY_FLAGS_LSB+:2] == '0)
  else $error("fi_entry_rx: grant passed from a peer without a session");

  a_credit_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      hub_credit_entry_valid |-> open_q[credit_source] &&
      hub_credit_entry.body[ENTRY_FLAGS_LSB+:2] == '0)
  else $error("fi_entry_rx: entry passed from a peer without a session");

  a_session_drop_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(event_session_drop))
  else $error("fi_entry_rx: unknown session drop event");

  a_sched_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      hub_sched_entry_valid |-> hub_sched_entry.entry_type == ENTRY_GRANT &&
      hub_sched_entry.body[DST_FI_LSB+:FI_ID_WIDTH] == node_id)
  else
    $error(
        "fi_entry_rx: scheduler given %0d for FI %0d",
        hub_sched_entry.entry_type,
        hub_sched_entry.body[DST_FI_LSB+:FI_ID_WIDTH]
    );

  a_credit_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      hub_credit_entry_valid |-> hub_credit_entry.entry_type inside
      {ENTRY_REQUEST, ENTRY_STATUS, ENTRY_DISCARD} &&
      hub_credit_entry.body[DST_FI_LSB+:FI_ID_WIDTH] == node_id)
  else
    $error(
        "fi_entry_rx: credit scheduler given %0d for FI %0d",
        hub_credit_entry.entry_type,
        hub_credit_entry.body[DST_FI_LSB+:FI_ID_WIDTH]
    );

  a_events_from_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_foreign | event_overflow) != '0 |-> ((event_foreign | event_overflow) & ~$past(
      rx_entry_valid
  )) == '0)
  else $error("fi_entry_rx: drop event without an entry");

  a_event_single :
  assert property (@(posedge clk) disable iff (!rst_n) (event_foreign & event_overflow) == '0)
  else $error("fi_entry_rx: one entry counted twice");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hub_sched_entry_valid, hub_credit_entry_valid}
  ))
  else $error("fi_entry_rx: unknown valid");

endmodule
