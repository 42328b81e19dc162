-f rtl/pe.f
-f dv/checkers/checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/pe_input/ats_pe_input_tb.sv
