-f rtl/common/common.f
-f rtl/link/link.f
rtl/fi/ats_fi_credit_sched_pkg.sv
rtl/fi/ats_fi_egress_pkg.sv
rtl/fi/ats_fi_packer_crc_pkg.sv
rtl/fi/ats_fi_credit_sched.sv
rtl/fi/ats_fi_credit_sched_end.sv
rtl/fi/ats_fi_credit_sched_entry.sv
rtl/fi/ats_fi_credit_sched_grant.sv
rtl/fi/ats_fi_credit_sched_hold.sv
rtl/fi/ats_fi_refresh_pace.sv
rtl/fi/ats_fi_credit_sched_report.sv
rtl/fi/ats_fi_credit_sched_room.sv
rtl/fi/ats_fi_credit_sched_select.sv
rtl/fi/ats_fi_egress.sv
rtl/fi/ats_fi_egress_account.sv
rtl/fi/ats_fi_egress_alloc.sv
rtl/fi/ats_fi_egress_buffer.sv
rtl/fi/ats_fi_egress_pack.sv
rtl/fi/ats_fi_egress_queue.sv
rtl/fi/ats_fi_egress_read_arb.sv
rtl/fi/ats_fi_egress_reasm.sv
rtl/fi/ats_fi_egress_walk.sv
rtl/fi/ats_fi_egress_write.sv
rtl/fi/ats_fi_entry_rx.sv
rtl/fi/ats_fi_entry_tx.sv
rtl/fi/ats_fi_packer.sv
rtl/fi/ats_fi_packer_close_fifo.sv
rtl/fi/ats_fi_packer_crc_close.sv
rtl/fi/ats_fi_packer_crc_terms.sv
rtl/fi/ats_fi_packer_write.sv
rtl/fi/ats_fi_packer_lane.sv
rtl/fi/ats_fi_packer_place.sv
rtl/fi/ats_fi_packer_ring.sv
rtl/fi/ats_fi_packer_sweep.sv
rtl/fi/ats_fi_reseq.sv
rtl/fi/ats_fi_reseq_append.sv
rtl/fi/ats_fi_reseq_mcast.sv
rtl/fi/ats_fi_reseq_expect.sv
rtl/fi/ats_fi_reseq_load.sv
rtl/fi/ats_fi_reseq_writeback.sv
rtl/fi/ats_fi_reseq_queue.sv
rtl/fi/ats_fi_reseq_active.sv
rtl/fi/ats_fi_reseq_release.sv
rtl/fi/ats_fi_reseq_store.sv
rtl/fi/ats_fi_reseq_sweep.sv
rtl/fi/ats_fi_session.sv
rtl/fi/ats_fi_spray.sv
rtl/fi/ats_fi_spray_alloc.sv
rtl/fi/ats_fi_spray_mcast.sv
rtl/fi/ats_fi_spray_plane.sv
rtl/fi/ats_fi_spray_queue.sv
rtl/fi/ats_fi_voq_bm.sv
rtl/fi/ats_fi_voq_bm_cellbuf.sv
rtl/fi/ats_fi_voq_bm_column.sv
rtl/fi/ats_fi_voq_bm_pool.sv
rtl/fi/ats_fi_voq_bm_count.sv
rtl/fi/ats_fi_voq_bm_table.sv
rtl/fi/ats_fi_voq_bm_links.sv
rtl/fi/ats_fi_voq_bm_queues.sv
rtl/fi/ats_fi_voq_sched.sv
rtl/fi/ats_fi_voq_sched_credit.sv
rtl/fi/ats_fi_voq_sched_intake.sv
rtl/fi/ats_fi_voq_sched_engine.sv
rtl/fi/ats_fi_voq_sched_entry.sv
rtl/fi/ats_fi_voq_sched_issue.sv
rtl/fi/ats_fi_voq_sched_seg.sv
rtl/fi/ats_fi_voq_sched_select.sv
rtl/fi/ats_fi_voq_sched_set.sv
rtl/fi/ats_fi_voq_sched_sweep.sv
rtl/csr/ats_csr_counters.sv
rtl/csr/ats_csr_count_bank.sv
rtl/csr/ats_csr_stats.sv
rtl/csr/ats_csr.sv
rtl/fi/ats_fi_top.sv
