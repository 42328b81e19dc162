+define+ATS_REPL_TB_LINKS=64
-f dv/unit/pe_replicate/ats_pe_replicate_tb.f
