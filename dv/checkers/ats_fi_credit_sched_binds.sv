// Checker binds for the egress credit scheduler

bind ats_fi_credit_sched ats_fi_credit_sched_chk #(
    .NUM_FI    (NUM_FI),
    .NUM_PLANES(NUM_PLANES)
) u_fi_credit_sched_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg                   (cfg),
    .link_up               (link_up),
    .credit_hub_entry_valid(credit_hub_entry_valid),
    .credit_hub_entry      (credit_hub_entry),
    .credit_hub_entry_ready(credit_hub_entry_ready),
    .grant                 (u_grant.p3_grant),
    .flush                 (u_grant.p3_flush),
    .flow                  (u_grant.p3_flow_q),
    .amount                (u_grant.p3_amount),
    .release_amount        (u_grant.p3_release),
    .grant_old             (u_grant.p3_grant_total_q),
    .grant_new             (u_grant.p3_grant_new),
    .req_total             (u_grant.p3_req_total_q),
    .seg_end               (u_grant.p3_seg_end_q),
    .outstanding           (u_grant.p3_outstanding_q),
    .deficit               (u_grant.p3_deficit_now),
    .dest_hold_valid       (dest_hold_valid),
    .dest_hold_flow        (dest_hold_flow),
    .class_hold_valid      (class_hold_valid),
    .class_hold_flow       (class_hold_flow),
    .return_valid          (return_valid),
    .return_flow           (return_flow),
    .return_amount         (return_amount),
    .release_valid         (release_valid),
    .release_flow          (release_flow),
    .pool_used             (u_grant.u_room.pool_used_q),
    .class_out             (u_grant.u_room.class_out_q),
    .occupancy             (u_grant.u_room.occupancy_q),
    .occupancy_sum         (u_grant.u_room.occupancy_sum_q)
);
