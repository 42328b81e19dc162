// Checker binds for the VOQ buffer manager

bind ats_fi_voq_bm ats_fi_voq_bm_chk #(
    .VOQ_CELLS (VOQ_CELLS),
    .NUM_PLANES(NUM_PLANES)
) u_voq_bm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .data_slot(frame.data_slot),
    .data_slot_local(data_slot_q),
    .data_slot_next(data_slot_next_q),
    .slot_phase(frame.data_slot_index[2:0]),
    .init_done(init_done),
    .write(packer_bm_write),
    .write_ready(bm_packer_write_ready),
    .splice_valid(packer_bm_splice_valid),
    .splice_ready(bm_packer_splice_ready),
    .splice_cells({
      packer_bm_splice[3].cells,
      packer_bm_splice[2].cells,
      packer_bm_splice[1].cells,
      packer_bm_splice[0].cells
    }),
    .pool_valid(bm_packer_pool_valid),
    .pool_cell(bm_packer_pool_cell),
    .pool_pop(packer_bm_pool_pop),
    .lane_count({
      CELL_COUNT_WIDTH'(pool_count[3]),
      CELL_COUNT_WIDTH'(pool_count[2]),
      CELL_COUNT_WIDTH'(pool_count[1]),
      CELL_COUNT_WIDTH'(pool_count[0])
    }),
    .held_count(stat_held_count),
    .s0_valid(splice_valid_q),
    .s0_cells(splice_q.cells),
    .s1_valid(u_queues.s1_valid_q),
    .s1_cells(u_queues.s1_q.cells),
    .queued_count(stat_queued_count),
    .in_read_count(stat_in_read_count),
    .deq_valid(sched_bm_deq_valid),
    .d1_valid(u_queues.d1_valid_q),
    .d1_queue_empty(u_queues.count_q[u_queues.d1_queue_q] == '0),
    .rsp_valid(bm_sched_deq_valid),
    .rsp_cell(bm_sched_deq.cell_ptr[PTR_WIDTH-1:0]),
    .seg_valid(bm_sched_seg_valid),
    .seg_cells(bm_sched_seg.cells),
    .read_valid(spray_bm_read_valid),
    .beat_valid(bm_spray_beat_valid),
    .free_valid(spray_bm_free_valid),
    .free_cell(spray_bm_free.cell_ptr[PTR_WIDTH-1:0])
);

bind ats_fi_voq_bm_column ats_fi_voq_bm_column_chk #(
    .BANKS            (BANKS),
    .WRITE_QUEUE_DEPTH(WRITE_QUEUE_DEPTH),
    .COUNT_WIDTH      (COUNT_WIDTH)
) u_column_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .push       (push),
    .pop        (pop),
    .issue      (issue),
    .count      (queue_count_q),
    .read_valid (read_valid_q),
    .bank_read  (ram_en_q & ~ram_we_q),
    .bank_write (bank_write),
    .issue_bank (head_bank),
    .stage_load (stage_load),
    .bank_open  (bank_open_q)
);

bind ats_fi_voq_bm_queues ats_fi_voq_bm_queues_chk #(
    .SUBLISTS(SUBLISTS),
    .SUB_BITS(SUB_BITS)
) u_queues_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .d1_valid          (d1_valid_q),
    .d1_stale          (d1_stale),
    .d1_turn           (d1_turn),
    .d1_left           (d1_state.left),
    .deq_valid         (deq_valid),
    .restart_write     (restart_write),
    .restart_same_queue(s1_queue_q == d0_queue)
);

bind ats_fi_voq_bm_links ats_fi_voq_bm_links_chk #(
    .VOQ_CELLS(VOQ_CELLS),
    .PTR_WIDTH(PTR_WIDTH)
) u_links_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_valid(read_valid),
    .read_cell (read_cell),
    .lane_write(lane_write),
    .lane_index(lane_write_index),
    .slot_valid(slot_valid),
    .slot_index(slot_index)
);

bind ats_fi_voq_bm_cellbuf ats_fi_voq_bm_cellbuf_chk #(
    .NUM_PLANES(NUM_PLANES)
) u_cellbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .data_slot  (data_slot),
    .active     (active_q),
    .beat       (beat_q),
    .pair_select(pair_select_q),
    .read_valid (read_valid)
);
