-f rtl/pe.f
-f dv/checkers/checkers.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/pe_out_sched/ats_pe_out_sched_tb.sv
