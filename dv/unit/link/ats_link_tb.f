-f rtl/common/common.f
-f dv/checkers/checkers.f
-f rtl/link/link.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/link/ats_link_tb_pkg.sv
dv/unit/link/ats_link_pcs_model.sv
dv/unit/link/ats_link_tb.sv
