// Checker binds for the spray

bind ats_fi_spray ats_fi_spray_chk #(
    .NUM_FI           (NUM_FI),
    .NUM_PLANES       (NUM_PLANES),
    .QUEUE_DEPTH      (QUEUE_DEPTH),
    .QUEUE_COUNT_WIDTH(QUEUE_COUNT_WIDTH),
    .RESERVE_WIDTH    (RESERVE_WIDTH)
) u_spray_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .frame             (frame),
    .alloc_valid       (sched_spray_alloc_valid),
    .alloc             (sched_spray_alloc),
    .alloc_ok          (unicast_alloc_ok),
    .mcast_ok          (spray_sched_mcast_ok),
    .room              (spray_sched_room),
    .desc_valid        (sched_spray_desc_valid),
    .desc              (sched_spray_desc),
    .pending_in_ready  (pending_in_ready),
    .pending_out_valid (pending_out_valid),
    .pending_out_mcast (pending_out.mcast),
    .link_up           (link_up),
    .purge             (purge_q),
    .cell_ready        (link_spray_cell_ready),
    .mask              (mask_q),
    .unicast_push      (unicast_push),
    .unicast_push_ready(unicast_push_ready),
    .mcast_push        (mcast_push),
    .mcast_push_ready  (mcast_push_ready),
    .unicast_count     (unicast_count),
    .unicast_reserved  (unicast_reserved_q),
    .mcast_reserved    (mcast_reserved_q),
    .read_valid        (spray_bm_read_valid),
    .free_valid        (free_valid),
    .discard_valid     (discard_valid),
    .planes_up         (spray_sched_planes_up),
    .beat_valid        (spray_link_beat_valid),
    .beat              (spray_link_beat)
);

bind ats_fi_spray_alloc ats_fi_spray_alloc_chk #(
    .NUM_DST    (NUM_DST),
    .NUM_PLANES (NUM_PLANES),
    .PLANE_WIDTH(PLANE_WIDTH),
    .DST_WIDTH  (DST_WIDTH)
) u_alloc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .healthy_mask(healthy_mask),
    .alloc_valid (alloc_valid),
    .alloc_dst   (alloc_dst),
    .alloc_plane (alloc_plane),
    .alloc_ok    (alloc_ok)
);

bind ats_fi_spray_queue ats_fi_spray_queue_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_data (push_data),
    .push_ready(push_ready),
    .pop_slot  (pop_slot),
    .pop_valid (pop_valid),
    .pop_data  (pop_data),
    .count     (count)
);

bind ats_fi_spray_mcast ats_fi_spray_mcast_chk #(
    .NUM_PLANES (NUM_PLANES),
    .PLANE_WIDTH(PLANE_WIDTH)
) u_mcast_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .open       (open_q),
    .open_plane (open_plane_q),
    .alloc_valid(alloc_valid),
    .alloc_class(alloc_class),
    .alloc_start(alloc_start)
);
