+define+ATS_PE_TB_LINKS=64
-f dv/unit/pe_buffer/ats_pe_buffer_tb.f
