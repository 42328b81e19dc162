-f rtl/common/common.f
rtl/csr/ats_csr_counters.sv
rtl/csr/ats_csr_count_bank.sv
rtl/csr/ats_csr_stats.sv
rtl/csr/ats_csr.sv
dv/checkers/ats_common_handshake_chk.sv
dv/checkers/ats_common_fifo_chk.sv
dv/checkers/ats_common_fifo_ram_chk.sv
dv/checkers/ats_common_ram_chk.sv
dv/checkers/ats_common_arb_chk.sv
dv/checkers/ats_common_arb_tree_chk.sv
dv/checkers/ats_common_binds.sv
dv/unit/fi_egress/ats_fi_egress_seglen_tb.sv
