[tasks]
compare_tree
prefix_adder

[options]
mode prove

[engines]
abc pdr

[script]
compare_tree: read_slang -G NUM_FI=2 --top ats_fi_credit_sched_entry ats_pkg.sv ats_fi_credit_sched_pkg.sv ats_ram_1r1w.sv ats_fi_credit_sched_entry.sv ats_formal_ahead_tree.sv
prefix_adder: read_slang -G NUM_PLANES=2 --top ats_fi_credit_sched_room ats_pkg.sv ats_fi_credit_sched_pkg.sv ats_fi_credit_sched_room.sv ats_formal_sum_tree.sv
prep

[files]
../../rtl/common/ats_pkg.sv
../../rtl/fi/ats_fi_credit_sched_pkg.sv
../../rtl/common/ats_ram_1r1w.sv
../../rtl/fi/ats_fi_credit_sched_entry.sv
../../rtl/fi/ats_fi_credit_sched_room.sv
ats_formal_ahead_tree.sv
ats_formal_sum_tree.sv
