rtl/common/ats_pkg.sv
rtl/common/ats_crc32_pkg.sv
rtl/common/ats_reset_sync.sv
rtl/common/ats_ram_1rw.sv
rtl/common/ats_ram_1rw_asap7.sv
rtl/common/ats_ram_1r1w.sv
rtl/common/ats_ram_1r1w_asap7.sv
rtl/common/ats_fifo_flop.sv
rtl/common/ats_fifo_ram.sv
rtl/common/ats_skid_buffer.sv
rtl/common/ats_arb_rr.sv
rtl/common/ats_arb_rr_tree.sv
rtl/common/ats_arb_wrr.sv
rtl/common/ats_crc32_beat.sv
rtl/common/ats_frame_timer.sv
