-f rtl/common/common.f
rtl/csr/ats_csr_counters.sv
rtl/csr/ats_csr_count_bank.sv
rtl/csr/ats_csr_stats.sv
rtl/csr/ats_csr.sv
