-f rtl/common/common.f
rtl/csr/ats_csr.sv
