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
rtl/fi/ats_fi_reseq_sweep.sv
rtl/fi/ats_fi_reseq_mcast.sv
rtl/fi/ats_fi_reseq.sv
