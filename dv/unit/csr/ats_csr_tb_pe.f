-f rtl/common/common.f
-f dv/checkers/checkers.f
+define+ATS_CSR_TB_PE
rtl/csr/ats_csr_counters.sv
rtl/csr/ats_csr_count_bank.sv
rtl/csr/ats_csr_stats.sv
rtl/csr/ats_csr.sv
dv/checkers/ats_top_apb_chk.sv
dv/unit/csr/ats_csr_tb.sv
