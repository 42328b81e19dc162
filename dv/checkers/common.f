dv/checkers/ats_common_arb_chk.sv
dv/checkers/ats_common_arb_tree_chk.sv
dv/checkers/ats_common_binds.sv
dv/checkers/ats_common_fifo_chk.sv
dv/checkers/ats_common_fifo_ram_chk.sv
dv/checkers/ats_common_frame_timer_chk.sv
dv/checkers/ats_common_handshake_chk.sv
dv/checkers/ats_common_ram_chk.sv
