-f rtl/common/common.f
+define+ATS_CSR_TB_PE
rtl/csr/ats_csr.sv
dv/unit/csr/ats_csr_tb.sv
