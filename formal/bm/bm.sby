[tasks]
bmc
reach_refill
reach_order
reach_prefetch

[options]
mode bmc
bmc: depth 14
~bmc: depth 14
~bmc: aigsmt none

[engines]
bmc: abc bmc3
~bmc: abc bmc3

[script]
reach_refill: read_slang -D REACH_REFILL --top ats_formal_bm ats_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_fi_voq_bm_pool.sv ats_fi_voq_bm_count.sv ats_fi_voq_bm_table.sv ats_fi_voq_bm_links.sv ats_fi_voq_bm_queues.sv ats_formal_bm.sv
reach_order: read_slang -D REACH_ORDER --top ats_formal_bm ats_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_fi_voq_bm_pool.sv ats_fi_voq_bm_count.sv ats_fi_voq_bm_table.sv ats_fi_voq_bm_links.sv ats_fi_voq_bm_queues.sv ats_formal_bm.sv
reach_prefetch: read_slang -D REACH_PREFETCH --top ats_formal_bm ats_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_fi_voq_bm_pool.sv ats_fi_voq_bm_count.sv ats_fi_voq_bm_table.sv ats_fi_voq_bm_links.sv ats_fi_voq_bm_queues.sv ats_formal_bm.sv
bmc: read_slang --top ats_formal_bm ats_pkg.sv ats_ram_1r1w.sv ats_fifo_flop.sv ats_fifo_ram.sv ats_fi_voq_bm_pool.sv ats_fi_voq_bm_count.sv ats_fi_voq_bm_table.sv ats_fi_voq_bm_links.sv ats_fi_voq_bm_queues.sv ats_formal_bm.sv
prep -top ats_formal_bm

[files]
../../rtl/common/ats_pkg.sv
../../rtl/common/ats_ram_1r1w.sv
../../rtl/common/ats_fifo_flop.sv
../../rtl/common/ats_fifo_ram.sv
../../rtl/fi/ats_fi_voq_bm_pool.sv
../../rtl/fi/ats_fi_voq_bm_count.sv
../../rtl/fi/ats_fi_voq_bm_table.sv
../../rtl/fi/ats_fi_voq_bm_links.sv
../../rtl/fi/ats_fi_voq_bm_queues.sv
ats_formal_bm.sv
