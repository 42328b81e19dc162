[tasks]
bmc
reach_release
reach_loss
reach_wait

[options]
mode bmc
depth 24
~bmc: aigsmt none

[engines]
abc bmc3

[script]
bmc: read_slang --top ats_formal_reseq ats_pkg.sv ats_fi_egress_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_arb_rr.sv ats_arb_rr_tree.sv ats_fi_reseq_store.sv ats_fi_reseq_append.sv ats_fi_reseq_expect.sv ats_fi_reseq_load.sv ats_fi_reseq_writeback.sv ats_fi_reseq_queue.sv ats_fi_reseq_active.sv ats_fi_reseq_release.sv ats_fi_reseq_sweep.sv ats_fi_reseq_mcast.sv ats_fi_reseq.sv ats_formal_reseq.sv
reach_release: read_slang -D REACH_RELEASE --top ats_formal_reseq ats_pkg.sv ats_fi_egress_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_arb_rr.sv ats_arb_rr_tree.sv ats_fi_reseq_store.sv ats_fi_reseq_append.sv ats_fi_reseq_expect.sv ats_fi_reseq_load.sv ats_fi_reseq_writeback.sv ats_fi_reseq_queue.sv ats_fi_reseq_active.sv ats_fi_reseq_release.sv ats_fi_reseq_sweep.sv ats_fi_reseq_mcast.sv ats_fi_reseq.sv ats_formal_reseq.sv
reach_loss: read_slang -D REACH_LOSS --top ats_formal_reseq ats_pkg.sv ats_fi_egress_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_arb_rr.sv ats_arb_rr_tree.sv ats_fi_reseq_store.sv ats_fi_reseq_append.sv ats_fi_reseq_expect.sv ats_fi_reseq_load.sv ats_fi_reseq_writeback.sv ats_fi_reseq_queue.sv ats_fi_reseq_active.sv ats_fi_reseq_release.sv ats_fi_reseq_sweep.sv ats_fi_reseq_mcast.sv ats_fi_reseq.sv ats_formal_reseq.sv
reach_wait: read_slang -D REACH_WAIT --top ats_formal_reseq ats_pkg.sv ats_fi_egress_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_arb_rr.sv ats_arb_rr_tree.sv ats_fi_reseq_store.sv ats_fi_reseq_append.sv ats_fi_reseq_expect.sv ats_fi_reseq_load.sv ats_fi_reseq_writeback.sv ats_fi_reseq_queue.sv ats_fi_reseq_active.sv ats_fi_reseq_release.sv ats_fi_reseq_sweep.sv ats_fi_reseq_mcast.sv ats_fi_reseq.sv ats_formal_reseq.sv
prep -top ats_formal_reseq

[files]
../../rtl/common/ats_pkg.sv
../../rtl/fi/ats_fi_egress_pkg.sv
../../rtl/common/ats_ram_1r1w.sv
../../rtl/common/ats_fifo_flop.sv
../../rtl/common/ats_fifo_ram.sv
../../rtl/common/ats_arb_rr.sv
../../rtl/common/ats_arb_rr_tree.sv
../../rtl/fi/ats_fi_reseq_store.sv
../../rtl/fi/ats_fi_reseq_append.sv
../../rtl/fi/ats_fi_reseq_expect.sv
../../rtl/fi/ats_fi_reseq_load.sv
../../rtl/fi/ats_fi_reseq_writeback.sv
../../rtl/fi/ats_fi_reseq_queue.sv
../../rtl/fi/ats_fi_reseq_active.sv
../../rtl/fi/ats_fi_reseq_release.sv
../../rtl/fi/ats_fi_reseq_sweep.sv
../../rtl/fi/ats_fi_reseq_mcast.sv
../../rtl/fi/ats_fi_reseq.sv
ats_formal_reseq.sv
