-f rtl/pe.f
-f dv/checkers/checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/pe_mcast/ats_pe_mcast_tb.sv
dv/unit/pe_mcast/ats_pe_mcast_tb64.sv
