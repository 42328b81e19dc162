rtl/link/ats_link_tx_local.sv
rtl/link/ats_link_tx.sv
rtl/link/ats_link_rx.sv
rtl/link/ats_link_rx_control.sv
rtl/link/ats_link_state.sv
rtl/link/ats_link.sv
