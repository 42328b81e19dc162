-f rtl/common/common.f
rtl/fi/ats_fi_credit_sched_pkg.sv
rtl/fi/ats_fi_credit_sched_end.sv
rtl/fi/ats_fi_credit_sched_entry.sv
rtl/fi/ats_fi_credit_sched_grant.sv
rtl/fi/ats_fi_credit_sched_hold.sv
rtl/fi/ats_fi_refresh_pace.sv
rtl/fi/ats_fi_credit_sched_report.sv
rtl/fi/ats_fi_credit_sched_room.sv
rtl/fi/ats_fi_credit_sched_select.sv
rtl/fi/ats_fi_credit_sched.sv
