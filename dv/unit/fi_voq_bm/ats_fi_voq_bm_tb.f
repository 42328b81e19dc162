-f rtl/common/common.f
-f rtl/sim/sim_macros.f
-f dv/checkers/checkers.f
rtl/fi/ats_fi_voq_bm_column.sv
rtl/fi/ats_fi_voq_bm_cellbuf.sv
rtl/fi/ats_fi_voq_bm_pool.sv
rtl/fi/ats_fi_voq_bm_count.sv
rtl/fi/ats_fi_voq_bm_table.sv
rtl/fi/ats_fi_voq_bm_links.sv
rtl/fi/ats_fi_voq_bm_queues.sv
rtl/fi/ats_fi_voq_bm.sv
dv/unit/fi_voq_bm/ats_fi_voq_bm_tb.sv
