-f rtl/common/common.f
rtl/fi/ats_fi_egress_pkg.sv
rtl/fi/ats_fi_reseq_store.sv
rtl/fi/ats_fi_reseq_append.sv
rtl/fi/ats_fi_reseq_expect.sv
rtl/fi/ats_fi_reseq_load.sv
rtl/fi/ats_fi_reseq_writeback.sv
rtl/fi/ats_fi_reseq_queue.sv
rtl/fi/ats_fi_reseq_active.sv
rtl/fi/ats_fi_reseq_release.sv
rtl/fi/ats_fi_reseq_mcast.sv
rtl/fi/ats_fi_reseq_sweep.sv
rtl/fi/ats_fi_reseq.sv
rtl/fi/ats_fi_egress_write.sv
rtl/fi/ats_fi_egress_alloc.sv
rtl/fi/ats_fi_egress_read_arb.sv
rtl/fi/ats_fi_egress_buffer.sv
rtl/fi/ats_fi_egress_reasm.sv
rtl/fi/ats_fi_egress_queue.sv
rtl/fi/ats_fi_egress_walk.sv
rtl/fi/ats_fi_egress_pack.sv
rtl/fi/ats_fi_egress_account.sv
rtl/fi/ats_fi_egress.sv
dv/checkers/ats_common_handshake_chk.sv
dv/checkers/ats_common_fifo_chk.sv
dv/checkers/ats_common_fifo_ram_chk.sv
dv/checkers/ats_common_ram_chk.sv
dv/checkers/ats_common_arb_chk.sv
dv/checkers/ats_common_arb_tree_chk.sv
dv/checkers/ats_common_binds.sv
dv/checkers/ats_fi_reseq_chk.sv
dv/checkers/ats_fi_reseq_binds.sv
dv/checkers/ats_fi_egress_chk.sv
dv/checkers/ats_fi_egress_binds.sv
dv/unit/fi_egress/ats_fi_egress_tb.sv
dv/unit/fi_egress/ats_fi_egress_tb_wide.sv
