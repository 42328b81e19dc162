+define+ATS_PE_TB_LINKS=16
-f dv/unit/pe_core/ats_pe_core_tb.f
