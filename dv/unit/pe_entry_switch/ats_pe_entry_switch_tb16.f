+define+ATS_PE_TB_LINKS=16
-f dv/unit/pe_entry_switch/ats_pe_entry_switch_tb.f
