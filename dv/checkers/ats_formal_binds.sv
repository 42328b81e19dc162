// Checker binds for the formal properties run in simulation

bind ats_fi_voq_bm ats_formal_bm_chk #(
    .NUM_FI    (NUM_FI),
    .VOQ_CELLS (VOQ_CELLS),
    .NUM_QUEUES(NUM_QUEUES)
) u_formal_bm_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .pool_valid  (bm_packer_pool_valid),
    .pool_cell   (bm_packer_pool_cell),
    .pool_pop    (packer_bm_pool_pop),
    .pool_count  (bm_packer_pool_count),
    .link_valid  (packer_bm_link_valid),
    .link        (packer_bm_link),
    .splice_valid(splice_valid_q),
    .splice      (splice_q),
    .rsp_valid   (bm_sched_deq_valid),
    .rsp         (bm_sched_deq),
    .free_valid  (spray_bm_free_valid),
    .free        (spray_bm_free)
);

bind ats_pe_buffer ats_formal_pe_buffer_chk #(
    .NUM_LINKS        (NUM_LINKS),
    .PE_CELLS         (PE_CELLS),
    .LANES            (LANES),
    .CELL_GROUPS      (CELL_GROUPS),
    .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
    .ROW_WIDTH        (ROW_WIDTH),
    .FREE_COUNT_WIDTH (FREE_COUNT_WIDTH)
) u_formal_pe_buffer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_grant   (lane_grant),
    .lane_group   (lane_group),
    .lane_row     (lane_row),
    .lane_desc    (lane_desc),
    .commit_link  (commit_link),
    .commit_desc  (commit_desc),
    .commit_ptr   (commit_ptr),
    .release_valid(group_release_valid),
    .release_row  (group_release_row),
    .arb_grant    (arb_grant),
    .arb_group    (arb_group),
    .arb_row      (arb_row),
    .arb_mcast    (arb_mcast),
    .arb_copies   (arb_copies),
    .free_valid   (group_free_valid),
    .free_mcast   (group_free_mcast),
    .free_row     (group_free_row),
    .free_count   (free_count)
);

bind ats_fi_credit_sched ats_formal_credit_chk #(
    .NUM_FI(NUM_FI)
) u_formal_credit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .init_done    (init_done),
    .end_valid    (egress_credit_end_valid),
    .credit_end   (egress_credit_end),
    .grant        (u_grant.p3_grant),
    .flush        (u_grant.p3_flush),
    .flow         (u_grant.p3_flow_q),
    .amount       (u_grant.p3_amount),
    .return_valid (return_valid),
    .return_flow  (return_flow),
    .return_amount(return_amount),
    .pool_used    (u_grant.u_room.pool_used_q),
    .class_out    (u_grant.u_room.class_out_q)
);

bind ats_fi_reseq ats_formal_reseq_chk #(
    .NUM_FI       (NUM_FI),
    .CELL_ID_WIDTH($bits(egress_reseq_cell.cell_id)),
    .FLOW_WIDTH   ($bits(reseq_egress_release.index))
) u_formal_reseq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .loss_timeout    (cfg.loss_timeout),
    .cell_valid      (egress_reseq_cell_valid),
    .cell_id         (egress_reseq_cell.cell_id),
    .cell_mcast      (egress_reseq_cell.mcast),
    .cell_flow       ({egress_reseq_cell.src_fi, egress_reseq_cell.traffic_class}),
    .cell_seq        (egress_reseq_cell.seq),
    .release_valid   (reseq_egress_release_valid),
    .release_ready   (reseq_egress_release_ready),
    .release_has_cell(reseq_egress_release.has_cell),
    .release_cell_id (reseq_egress_release.cell_id),
    .release_mcast   (reseq_egress_release.mcast),
    .release_index   (reseq_egress_release.index),
    .release_gap     (reseq_egress_release.gap),
    .release_drop    (reseq_egress_release.drop),
    .status_valid    (u_sweep.status_taken),
    .status_flow     ({credit_reseq_status.src_fi, credit_reseq_status.traffic_class}),
    .status_next     (credit_reseq_status.next_seq),
    .pop_valid       (u_release.release_valid),
    .pop_flow        (u_release.release_cell.index),
    .pop_seq         (u_release.release_seq),
    .pop_stale       (u_release.release_cell.drop),
    .pop_flush       (u_release.flush_drop),
    .flush_close     (u_release.flush_close_valid),
    .flush_flow      (FLOW_WIDTH'(u_release.flush_close_flow)),
    .skip_valid      (u_release.loss_push),
    .skip_flow       (u_release.act_flow),
    .skip_seq        (u_release.exit_state.expect_seq),
    .engine_free     (u_release.release_allow && u_release.loss_room)
);
