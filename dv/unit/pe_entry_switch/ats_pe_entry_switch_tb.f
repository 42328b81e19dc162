-f rtl/pe.f
-f dv/checkers/checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/pe_entry_switch/ats_pe_entry_switch_tb.sv
