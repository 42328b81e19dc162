-f dv/checkers/common.f
dv/checkers/ats_csr_chk.sv
dv/checkers/ats_csr_counters_chk.sv
dv/checkers/ats_csr_count_bank_chk.sv
dv/checkers/ats_link_chk.sv
dv/checkers/ats_link_rx_chk.sv
dv/checkers/ats_link_rx_control_chk.sv
dv/checkers/ats_link_tx_chk.sv
dv/checkers/ats_pe_buffer_chk.sv
dv/checkers/ats_pe_buffer_queue_chk.sv
dv/checkers/ats_pe_buffer_group_chk.sv
dv/checkers/ats_pe_buffer_alloc_chk.sv
dv/checkers/ats_pe_buffer_read_arb_chk.sv
dv/checkers/ats_pe_buffer_output_chk.sv
dv/checkers/ats_pe_entry_switch_chk.sv
dv/checkers/ats_pe_input_chk.sv
dv/checkers/ats_pe_out_sched_chk.sv
dv/checkers/ats_pe_mcast_allow_chk.sv
dv/checkers/ats_pe_buffer_replicate_chk.sv
dv/checkers/ats_link_binds.sv
dv/checkers/ats_pe_binds.sv
dv/checkers/ats_csr_binds.sv
