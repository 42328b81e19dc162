-f rtl/common/common.f
-f rtl/sim/sim_macros.f
rtl/fi/ats_fi_egress_pkg.sv
-f dv/checkers/checkers.f
rtl/fi/ats_fi_voq_sched_set.sv
rtl/fi/ats_fi_voq_sched_credit.sv
rtl/fi/ats_fi_voq_sched_seg.sv
rtl/fi/ats_fi_voq_sched_intake.sv
rtl/fi/ats_fi_voq_sched_engine.sv
rtl/fi/ats_fi_voq_sched_select.sv
rtl/fi/ats_fi_voq_sched_issue.sv
rtl/fi/ats_fi_voq_sched_sweep.sv
rtl/fi/ats_fi_refresh_pace.sv
rtl/fi/ats_fi_voq_sched_entry.sv
rtl/fi/ats_fi_voq_sched.sv
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/fi_voq_sched/ats_fi_voq_sched_tb.sv
dv/unit/fi_voq_sched/ats_fi_voq_sched_tb64.sv
dv/unit/fi_voq_sched/ats_fi_voq_sched_tb_late.sv
dv/unit/fi_voq_sched/ats_fi_voq_sched_tb_bound.sv
