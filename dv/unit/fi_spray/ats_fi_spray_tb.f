-f rtl/common/common.f
-f rtl/sim/sim_macros.f
rtl/fi/ats_fi_egress_pkg.sv
-f dv/checkers/checkers.f
rtl/fi/ats_fi_spray_alloc.sv
rtl/fi/ats_fi_spray_queue.sv
rtl/fi/ats_fi_spray_plane.sv
rtl/fi/ats_fi_spray_mcast.sv
rtl/fi/ats_fi_spray.sv
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/fi_spray/ats_fi_spray_bench.sv
dv/unit/fi_spray/ats_fi_spray_tb.sv
dv/unit/fi_spray/ats_fi_spray_tb8.sv
