dv/pe_top/pe_top64.vlt
+define+ATS_PE_TOP_LINKS=64
-f dv/pe_top/pe_top.f
