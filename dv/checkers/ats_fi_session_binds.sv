// Checker binds for the FI session

bind ats_fi_session ats_fi_session_chk #(
    .NUM_FI(NUM_FI)
) u_fi_session_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .state                      (state_q),
    .session_open               (session_open),
    .flush_pending              (flush_pending_q),
    .link_hold                  (link_hold),
    .session_hub_entry_valid    (session_hub_entry_valid),
    .session_hub_entry          (session_hub_entry),
    .session_credit_flush_valid (session_credit_flush_valid),
    .session_credit_flush_source(session_credit_flush_source),
    .session_egress_flush_valid (session_egress_flush_valid),
    .session_egress_flush_source(session_egress_flush_source),
    .session_sched_flush_valid  (session_sched_flush_valid),
    .session_sched_flush_dest   (session_sched_flush_dest)
);
