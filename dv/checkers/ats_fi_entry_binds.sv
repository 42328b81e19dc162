// Checker binds for the FI entry hub

bind ats_fi_entry_rx ats_fi_entry_rx_chk #(
    .NUM_FI    (NUM_FI),
    .NUM_PLANES(NUM_PLANES)
) u_fi_entry_rx_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .node_id               (node_id),
    .rx_entry_valid        (rx_entry_valid),
    .hub_sched_entry_valid (hub_sched_entry_valid),
    .hub_sched_entry       (hub_sched_entry),
    .hub_credit_entry_valid(hub_credit_entry_valid),
    .hub_credit_entry      (hub_credit_entry),
    .session_open          (session_open),
    .event_session_drop    (event_session_drop),
    .event_foreign         (event_foreign),
    .event_overflow        (event_overflow)
);

bind ats_fi_entry_tx ats_fi_entry_tx_chk #(
    .NUM_FI    (NUM_FI),
    .NUM_PLANES(NUM_PLANES)
) u_fi_entry_tx_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sched_hub_entry_valid (sched_hub_entry_valid),
    .sched_hub_entry       (sched_hub_entry),
    .hub_sched_entry_ready (hub_sched_entry_ready),
    .credit_hub_entry_valid(credit_hub_entry_valid),
    .credit_hub_entry      (credit_hub_entry),
    .hub_credit_entry_ready(hub_credit_entry_ready),
    .link_state            (link_state),
    .link_reachable        (link_reachable),
    .tx_entry_ready        (tx_entry_ready),
    .tx_entry_valid        (tx_entry_valid),
    .tx_entry              (tx_entry)
);
