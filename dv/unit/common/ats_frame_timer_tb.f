-f rtl/common/common.f
-f dv/unit/common/common_checkers.f
dv/unit/common/ats_frame_timer_tb.sv
