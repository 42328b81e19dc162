// Checker binds for the PE

bind ats_pe_buffer ats_pe_buffer_chk #(
    .NUM_LINKS        (NUM_LINKS),
    .PE_CELLS         (PE_CELLS),
    .CELL_GROUPS      (CELL_GROUPS),
    .LANES            (LANES),
    .ROW_WIDTH        (ROW_WIDTH),
    .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
    .FREE_COUNT_WIDTH (FREE_COUNT_WIDTH),
    .COUNT_WIDTH      (COUNT_WIDTH),
    .QUEUES_PER_OUTPUT(QUEUES_PER_OUTPUT),
    .QUEUE_INDEX_WIDTH(QUEUE_INDEX_WIDTH)
) u_buffer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .frame           (frame),
    .start_valid     (ingress_buffer_start_valid),
    .start           (ingress_buffer_start),
    .lane_grant      (lane_grant),
    .lane_group      (lane_group),
    .lane_row        (lane_row),
    .write_mask      (write_mask),
    .free_count      (free_count),
    .group_free_valid(group_free_valid),
    .group_free_row  (group_free_row),
    .release_valid   (group_release_valid),
    .release_row     (group_release_row),
    .write_valid     (write_valid),
    .lane_drop       (lane_drop),
    .read_valid      (read_valid),
    .arb_req         (arb_req),
    .arb_chosen      (arb_chosen),
    .arb_grant       (arb_grant),
    .deq_valid       (deq_valid),
    .deq_index       (deq_index),
    .queue_count     (queue_count),
    .pick_valid      (sched_buffer_pick_valid),
    .pick            (sched_buffer_pick),
    .uc_ready        (buffer_sched_uc_ready),
    .mc_ready        (buffer_sched_mc_ready)
);

bind ats_pe_buffer ats_pe_buffer_queue_chk #(
    .NUM_LINKS        (NUM_LINKS),
    .CELL_GROUPS      (CELL_GROUPS),
    .LANES            (LANES),
    .ROW_WIDTH        (ROW_WIDTH),
    .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
    .PTR_WIDTH        (PTR_WIDTH),
    .COUNT_WIDTH      (COUNT_WIDTH),
    .QUEUES_PER_OUTPUT(QUEUES_PER_OUTPUT),
    .QUEUE_INDEX_WIDTH(QUEUE_INDEX_WIDTH)
) u_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_link    (commit_link),
    .commit_desc    (commit_desc),
    .commit_ptr     (commit_ptr),
    .lane_read_valid(lane_read_valid),
    .lane_read_group(lane_read_group),
    .read_row       (read_row),
    .grant          (arb_grant),
    .deq_valid      (deq_valid),
    .deq_index      (deq_index),
    .queue_head     (queue_head),
    .queue_count    (queue_count),
    .pick_valid     (sched_buffer_pick_valid),
    .pick           (sched_buffer_pick),
    .pick_ready     (buffer_sched_pick_ready)
);

bind ats_pe_buffer_output ats_pe_buffer_output_chk #(
    .HISTORY    (HISTORY),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_output_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_valid (slot_valid_q),
    .hist_valid (hist_valid_q),
    .hist_entry (hist_cell_q),
    .unload_now (unload_now),
    .unload_cell(unload_cell),
    .unload_beat(unload_beat),
    .arb_chosen (arb_output_chosen),
    .arb_grant  (arb_output_grant),
    .arb_req    (output_arb_req),
    .used       (used_q),
    .fill_cell  (fill_cell_q),
    .flight_count(flight_count_q),
    .beat_valid (output_link_beat_valid),
    .beat       (output_link_beat),
    .cell_ready (link_output_cell_ready),
    .link_up    (link_output_up),
    .pick_valid (sched_output_pick_valid),
    .pick_mcast (sched_output_pick.mcast),
    .pick_ready (output_sched_pick_ready),
    .req_valid  (req_valid_q),
    .req_mcast  (req_mcast_q),
    .held_valid (pick_valid_q),
    .held_mcast (pick_mcast),
    .held_ahead (ahead),
    .deq_valid  (deq_valid_q),
    .deq_mcast  (deq_index_q[QUEUE_INDEX_WIDTH-1]),
    .flight_mcast((flight_count_q > 2'd0 && flight_mcast_q[0]) ||
                  (flight_count_q > 2'd1 && flight_mcast_q[1])),
    .uc_count   (queue_output_uc_count),
    .uc_held    (held_q),
    .uc_ready   (output_sched_uc_ready)
);

bind ats_pe_buffer_group ats_pe_buffer_group_chk #(
    .REFCOUNT_WIDTH(REFCOUNT_WIDTH)
) u_group_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_start  (read_start),
    .write_start (write_start),
    .refcount_now(refcount_now),
    .last_count  (stage_last_q)
);

bind ats_pe_buffer_alloc ats_pe_buffer_alloc_chk #(
    .CELL_GROUPS      (CELL_GROUPS),
    .LANES            (LANES),
    .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
    .FREE_COUNT_WIDTH (FREE_COUNT_WIDTH),
    .ROW_WIDTH        (ROW_WIDTH),
    .STAGES           (STAGES),
    .CANDIDATES       (CANDIDATES),
    .AHEAD            (AHEAD)
) u_alloc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .avail       (rotated),
    .next_valid  (next_valid),
    .hold_valid  (hold_valid),
    .hold_group  (hold_group),
    .return_valid(return_valid_q),
    .return_group(return_group_q),
    .open_count  (open_q),
    .free_count  (alloc_free_count),
    .lane_grant  (alloc_lane_grant),
    .lane_group  (alloc_lane_group),
    .lane_row    (alloc_lane_row),
    .write_mask  (alloc_write_mask),
    .group_row   (alloc_group_row)
);

bind ats_pe_buffer_read_arb ats_pe_buffer_read_arb_chk #(
    .NUM_OUTPUTS      (NUM_OUTPUTS),
    .LANES            (LANES),
    .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
    .ROW_WIDTH        (ROW_WIDTH),
    .STAGE_LANES      (STAGE_LANES),
    .STAGES           (STAGES)
) u_read_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .group      (output_arb_group),
    .row        (output_arb_row),
    .grant      (arb_output_grant),
    .chosen     (arb_output_chosen),
    .write_valid(alloc_arb_write_valid),
    .write_group(alloc_arb_write_group),
    .claim_valid(claim_valid_q),
    .claim_group(claim_group_q),
    .lane_valid (arb_lane_valid),
    .lane_group (arb_lane_group),
    .lane_row   (lane_row_q)
);

bind ats_pe_out_sched ats_pe_out_sched_chk #(
    .NUM_LINKS(NUM_LINKS)
) u_out_sched_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .frame     (frame),
    .uc_ready  (buffer_sched_uc_ready),
    .mc_ready  (buffer_sched_mc_ready),
    .mc_seg_end(buffer_sched_mc_seg_end),
    .paused    (link_sched_paused),
    .pick_valid(sched_buffer_pick_valid),
    .pick      (sched_buffer_pick),
    .pick_ready(buffer_sched_pick_ready)
);

bind ats_pe_input ats_pe_input_chk u_input_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (link_input_beat_valid),
    .beat         (link_input_beat),
    .arrive_keep  (arrive_keep_q),
    .arrive_beat  (arrive_beat_q),
    .start_now    (start_now),
    .read_active  (read_active_q),
    .read_beat    (read_beat_q),
    .elastic_drop (input_elastic_drop),
    .close_now    (close_now),
    .close_pending(close_pending_q),
    .marker_now   (marker_now)
);

bind ats_pe_entry_switch ats_pe_entry_switch_chk #(
    .NUM_LINKS(NUM_LINKS)
) u_entry_switch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .grant_to_input(grant_to_input),
    .in_valid      (in_valid),
    .in_pop        (in_pop),
    .out_valid     (switch_link_entry_valid),
    .out_entry     (switch_link_entry),
    .out_ready     (link_switch_entry_ready),
    .link_up       (link_switch_up)
);

bind ats_pe_mcast_allow ats_pe_mcast_allow_chk #(
    .PE_CELLS (PE_CELLS),
    .SUM_WIDTH(SUM_WIDTH)
) u_mcast_allow_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .grant            (grant),
    .need             (need),
    .cap              (cap_q),
    .free_cells       (buffer_allow_free_cells),
    .committed        (committed_q),
    .visit_wanted     (link_allow_wanted[decide_q]),
    .visit_granted    (granted_q[decide_q]),
    .want             (want_q)
);

bind ats_pe_buffer_replicate ats_pe_buffer_replicate_chk #(
    .NUM_LINKS        (NUM_LINKS),
    .QUEUE_DEPTH      (QUEUE_DEPTH),
    .ENTRY_COUNT_WIDTH(ENTRY_COUNT_WIDTH),
    .LANES            (LANES),
    .LANE_SEGMENTS    (LANE_SEGMENTS),
    .USED_WIDTH       (USED_WIDTH),
    .TAG_WIDTH        (TAG_WIDTH)
) u_replicate_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .members      (repl_queue_members),
    .enqueue_class(repl_queue_class),
    .copies       (enqueue_copies_q),
    .refused      (repl_refused_valid),
    .entries      (queue_repl_mc_entries),
    .lookup_rsp   (table_repl_lookup_rsp_valid),
    .rsp_wait     (rsp_wait_q),
    .open         (commit_repl_open),
    .close        (commit_repl_valid),
    .close_tag    (close_tag),
    .head_tag     (head_ptr_q),
    .sweep        (sweep_active_q),
    .lookup_room  (lookup_room),
    .lane_room    (repl_lane_room),
    .used         (used),
    .ring_count   (ring_count),
    .answered     (unpopped_answers),
    .enqueue_valid(enqueue_valid_q),
    .walk_push    (walk_push),
    .walk_room    (walk_in_ready)
);
