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
dv/checkers/ats_common_handshake_chk.sv
dv/checkers/ats_common_fifo_chk.sv
dv/checkers/ats_common_fifo_ram_chk.sv
dv/checkers/ats_common_ram_chk.sv
dv/checkers/ats_common_arb_chk.sv
dv/checkers/ats_common_arb_tree_chk.sv
dv/checkers/ats_common_binds.sv
dv/checkers/ats_fi_reseq_chk.sv
dv/checkers/ats_fi_reseq_binds.sv
dv/checkers/ats_formal_reseq_chk.sv
dv/checkers/ats_formal_binds.sv
dv/unit/fi_reseq/ats_fi_reseq_tb.sv
dv/unit/fi_reseq/ats_fi_reseq_tb_wide.sv
