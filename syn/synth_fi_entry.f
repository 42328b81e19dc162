-f rtl/common/common.f
-f rtl/link/link.f
rtl/fi/ats_fi_entry_rx.sv
rtl/fi/ats_fi_entry_tx.sv
