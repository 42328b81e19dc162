-f rtl/pe.f
-f dv/checkers/checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/pe_buffer/ats_pe_buffer_tb.sv
