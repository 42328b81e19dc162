-f rtl/common/common.f
+define+ATS_CREDIT_TB_FULL
rtl/fi/ats_fi_credit_sched_pkg.sv
rtl/fi/ats_fi_credit_sched_entry.sv
rtl/fi/ats_fi_credit_sched_end.sv
rtl/fi/ats_fi_credit_sched_select.sv
rtl/fi/ats_fi_credit_sched_room.sv
rtl/fi/ats_fi_credit_sched_hold.sv
rtl/fi/ats_fi_credit_sched_grant.sv
rtl/fi/ats_fi_refresh_pace.sv
rtl/fi/ats_fi_credit_sched_report.sv
rtl/fi/ats_fi_credit_sched.sv
dv/checkers/ats_common_handshake_chk.sv
dv/checkers/ats_common_fifo_chk.sv
dv/checkers/ats_common_fifo_ram_chk.sv
dv/checkers/ats_common_ram_chk.sv
dv/checkers/ats_common_arb_chk.sv
dv/checkers/ats_common_arb_tree_chk.sv
dv/checkers/ats_common_binds.sv
dv/checkers/ats_fi_credit_sched_chk.sv
dv/checkers/ats_fi_credit_sched_binds.sv
dv/unit/fi_credit_sched/ats_fi_credit_sched_tb.sv
