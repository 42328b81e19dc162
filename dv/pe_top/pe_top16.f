+define+ATS_PE_TOP_LINKS=16
-f dv/pe_top/pe_top.f
