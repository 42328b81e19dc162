-f dv/unit/pe_buffer/ats_pe_buffer_tb.f
dv/checkers/ats_formal_pe_buffer_chk.sv
dv/checkers/ats_formal_binds.sv
