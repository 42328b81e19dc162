rtl/fi/ats_fi_egress_pkg.sv
rtl/fi/ats_fi_credit_sched_pkg.sv
dv/checkers/ats_common_handshake_chk.sv
dv/checkers/ats_common_fifo_chk.sv
dv/checkers/ats_common_fifo_ram_chk.sv
dv/checkers/ats_common_ram_chk.sv
dv/checkers/ats_common_arb_chk.sv
dv/checkers/ats_common_arb_tree_chk.sv
dv/checkers/ats_common_frame_timer_chk.sv
dv/checkers/ats_common_binds.sv
dv/checkers/ats_pe_buffer_chk.sv
dv/checkers/ats_pe_buffer_queue_chk.sv
dv/checkers/ats_pe_buffer_output_chk.sv
dv/checkers/ats_pe_buffer_group_chk.sv
dv/checkers/ats_pe_buffer_alloc_chk.sv
dv/checkers/ats_pe_buffer_read_arb_chk.sv
dv/checkers/ats_pe_out_sched_chk.sv
dv/checkers/ats_pe_mcast_allow_chk.sv
dv/checkers/ats_pe_buffer_replicate_chk.sv
dv/checkers/ats_pe_input_chk.sv
dv/checkers/ats_pe_entry_switch_chk.sv
dv/checkers/ats_pe_binds.sv
dv/checkers/ats_link_chk.sv
dv/checkers/ats_link_tx_chk.sv
dv/checkers/ats_link_rx_chk.sv
dv/checkers/ats_link_rx_control_chk.sv
dv/checkers/ats_link_binds.sv
dv/checkers/ats_fi_entry_rx_chk.sv
dv/checkers/ats_fi_entry_tx_chk.sv
dv/checkers/ats_fi_entry_binds.sv
dv/checkers/ats_fi_session_chk.sv
dv/checkers/ats_fi_session_binds.sv
dv/checkers/ats_fi_packer_chk.sv
dv/checkers/ats_fi_packer_binds.sv
dv/checkers/ats_fi_voq_bm_chk.sv
dv/checkers/ats_fi_voq_bm_column_chk.sv
dv/checkers/ats_fi_voq_bm_queues_chk.sv
dv/checkers/ats_fi_voq_bm_links_chk.sv
dv/checkers/ats_fi_voq_bm_cellbuf_chk.sv
dv/checkers/ats_fi_voq_bm_binds.sv
dv/checkers/ats_fi_credit_sched_chk.sv
dv/checkers/ats_fi_credit_sched_binds.sv
dv/checkers/ats_fi_reseq_chk.sv
dv/checkers/ats_fi_reseq_binds.sv
dv/checkers/ats_fi_egress_chk.sv
dv/checkers/ats_fi_egress_binds.sv
dv/checkers/ats_fi_voq_sched_chk.sv
dv/checkers/ats_fi_voq_sched_binds.sv
dv/checkers/ats_fi_spray_chk.sv
dv/checkers/ats_fi_spray_mcast_chk.sv
dv/checkers/ats_fi_spray_alloc_chk.sv
dv/checkers/ats_fi_spray_queue_chk.sv
dv/checkers/ats_fi_spray_binds.sv
dv/checkers/ats_csr_chk.sv
dv/checkers/ats_csr_counters_chk.sv
dv/checkers/ats_csr_count_bank_chk.sv
dv/checkers/ats_csr_binds.sv
