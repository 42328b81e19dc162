-f rtl/common/common.f
-f dv/checkers/checkers.f
rtl/fi/ats_fi_entry_rx.sv
rtl/fi/ats_fi_entry_tx.sv
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/fi_entry/ats_fi_entry_tb.sv
dv/unit/fi_entry/ats_fi_entry_tb8.sv
