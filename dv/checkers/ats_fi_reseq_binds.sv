// Checker binds for the resequencer

bind ats_fi_reseq ats_fi_reseq_chk #(
    .NUM_FLOWS (NUM_FLOWS),
    .NUM_PLANES(NUM_PLANES)
) u_reseq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .release_valid    (reseq_egress_release_valid),
    .release_ready    (reseq_egress_release_ready),
    .release_data     (reseq_egress_release),
    .loss_valid       (reseq_egress_loss_valid),
    .loss_ready       (reseq_egress_loss_ready),
    .loss             (reseq_egress_loss),
    .pop              (u_release.release_valid),
    .pop_cell         (u_release.release_cell),
    .pop_seq          (u_release.release_seq),
    .pop_flush        (u_release.flush_drop),
    .flush_close      (u_release.flush_close_valid),
    .flush_flow       (u_release.flush_close_flow),
    .skip_applied     (u_release.loss_push),
    .skip_flow        (FLOW_INDEX_WIDTH'(u_release.act_flow)),
    .act_valid        (u_release.act_valid),
    .act_flow         (FLOW_INDEX_WIDTH'(u_release.act_flow)),
    .act_head_valid   (NUM_PLANES'(u_release.u_active.act_q.head_valid)),
    .busy             (u_store.busy_q),
    .head_set_en      (head_set_en),
    .head_set_plane   (head_set_plane),
    .busy_clear_en    (busy_clear_en),
    .cell_valid       (u_mcast.event_q),
    .cell_mcast       (1'b1),
    .event_fifo_ready (u_mcast.fifo_ready),
    .status_valid     (credit_reseq_status_valid),
    .status           (credit_reseq_status),
    .skip_valid       (skip_valid),
    .skip_request_flow(skip_flow),
    .skip_request_seq (skip_seq)
);
