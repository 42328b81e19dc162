[tasks]
bmc
reach_grant

[options]
mode bmc
bmc: depth 26
~bmc: depth 26
~bmc: aigsmt none

[engines]
bmc: abc bmc3
~bmc: abc bmc3

[script]
reach_grant: read_slang -D REACH_GRANT --top ats_formal_credit ats_pkg.sv ats_fi_credit_sched_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_arb_rr.sv ats_arb_rr_tree.sv ats_fi_credit_sched_entry.sv ats_fi_credit_sched_end.sv ats_fi_credit_sched_select.sv ats_fi_credit_sched_room.sv ats_fi_credit_sched_hold.sv ats_fi_credit_sched_grant.sv ats_fi_refresh_pace.sv ats_fi_credit_sched_report.sv ats_fi_credit_sched.sv ats_formal_credit.sv
bmc: read_slang --top ats_formal_credit ats_pkg.sv ats_fi_credit_sched_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_arb_rr.sv ats_arb_rr_tree.sv ats_fi_credit_sched_entry.sv ats_fi_credit_sched_end.sv ats_fi_credit_sched_select.sv ats_fi_credit_sched_room.sv ats_fi_credit_sched_hold.sv ats_fi_credit_sched_grant.sv ats_fi_refresh_pace.sv ats_fi_credit_sched_report.sv ats_fi_credit_sched.sv ats_formal_credit.sv
prep -top ats_formal_credit

[files]
../../rtl/common/ats_pkg.sv
../../rtl/fi/ats_fi_credit_sched_pkg.sv
../../rtl/common/ats_ram_1r1w.sv
../../rtl/common/ats_fifo_flop.sv
../../rtl/common/ats_fifo_ram.sv
../../rtl/common/ats_arb_rr.sv
../../rtl/common/ats_arb_rr_tree.sv
../../rtl/fi/ats_fi_credit_sched_entry.sv
../../rtl/fi/ats_fi_credit_sched_end.sv
../../rtl/fi/ats_fi_credit_sched_select.sv
../../rtl/fi/ats_fi_credit_sched_room.sv
../../rtl/fi/ats_fi_credit_sched_hold.sv
../../rtl/fi/ats_fi_credit_sched_grant.sv
../../rtl/fi/ats_fi_refresh_pace.sv
../../rtl/fi/ats_fi_credit_sched_report.sv
../../rtl/fi/ats_fi_credit_sched.sv
ats_formal_credit.sv
