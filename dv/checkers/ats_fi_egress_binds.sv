// Checker binds for the egress

bind ats_fi_egress ats_fi_egress_chk #(
    .NUM_PLANES  (NUM_PLANES),
    .EGRESS_CELLS(EGRESS_CELLS)
) u_egress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .beat_valid    (link_egress_beat_valid),
    .beat          (link_egress_beat),
    .stage_in_ready(u_write.stage_in_ready),
    .tvalid        (fi_host_tvalid),
    .tready        (fi_host_tready),
    .tdata         (fi_host_tdata),
    .tkeep         (fi_host_tkeep),
    .tlast         (fi_host_tlast),
    .tuser         (fi_host_tuser),
    .gap_error     (events.gap_error),
    .alloc_valid   (alloc_valid),
    .alloc_spare_valid(alloc_spare_valid),
    .alloc_ok      (alloc_ok),
    .alloc_cell    (alloc_cell),
    .grant_valid   (grant_valid),
    .grant_visit   (tent_visit_q),
    .free_valid    (free_valid),
    .free_cell     (free_cell),
    .enqueue_count (u_reasm.enqueue_count_q),
    .unicast_held  (egress_credit_held),
    .mcast_held    (u_account.mcast_held_q)
);

// A flush asked of the egress is held, with its source, until taken
bind ats_fi_egress ats_common_handshake_chk #(
    .WIDTH($bits(session_egress_flush_source))
) u_flush_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(session_egress_flush_valid),
    .ready(egress_session_flush_ready),
    .data (session_egress_flush_source)
);
