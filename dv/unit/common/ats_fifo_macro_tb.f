+define+ATS_ASAP7_MACROS
-f dv/unit/common/ats_fifo_tb.f
