-f rtl/common/common.f
rtl/csr/ats_csr.sv
dv/unit/csr/ats_csr_tb.sv
