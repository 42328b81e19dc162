-f rtl/pe.f
-f dv/checkers/checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/link/ats_link_tb_pkg.sv
dv/unit/pe_core/ats_pe_core_tb.sv
