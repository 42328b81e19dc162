-f rtl/common/common.f
-f dv/unit/common/common_checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/common/ats_arb_tb.sv
