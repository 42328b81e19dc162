+define+ATS_PE_TB_LINKS=16
-f dv/unit/pe_buffer/ats_pe_buffer_tb_formal.f
