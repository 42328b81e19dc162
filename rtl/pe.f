-f rtl/common/common.f
-f rtl/link/link.f
rtl/pe/ats_pe_route_table.sv
rtl/pe/ats_pe_group_table.sv
rtl/pe/ats_pe_input.sv
rtl/pe/ats_pe_mcast_allow.sv
rtl/pe/ats_pe_entry_switch.sv
rtl/pe/ats_pe_ingress.sv
rtl/pe/ats_pe_buffer_write.sv
rtl/pe/ats_pe_buffer_alloc.sv
rtl/pe/ats_pe_buffer_group.sv
rtl/pe/ats_pe_buffer_read_arb.sv
rtl/pe/ats_pe_buffer_queues.sv
rtl/pe/ats_pe_buffer_output.sv
rtl/pe/ats_pe_buffer_mcast_queues.sv
rtl/pe/ats_pe_buffer_replicate.sv
rtl/pe/ats_pe_buffer.sv
rtl/pe/ats_pe_out_sched.sv
rtl/pe/ats_pe_class_stat.sv
rtl/pe/ats_pe_core.sv
rtl/csr/ats_csr_counters.sv
rtl/csr/ats_csr_count_bank.sv
rtl/csr/ats_csr_stats.sv
rtl/csr/ats_csr.sv
rtl/pe/ats_pe_top.sv
