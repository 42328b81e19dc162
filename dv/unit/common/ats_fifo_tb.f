-f rtl/common/common.f
-f rtl/sim/sim_macros.f
-f dv/unit/common/common_checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/common/ats_fifo_harness.sv
dv/unit/common/ats_fifo_tb.sv
