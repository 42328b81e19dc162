+define+ATS_PE_TOP_LINKS=64
-f dv/pe_top/pe_top.f
