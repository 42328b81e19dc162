-f rtl/common/common.f
-f dv/checkers/checkers.f
dv/gate/ats_gate_known_chk.sv
dv/gate/ats_link_gate_binds.sv
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/link/ats_link_tb_pkg.sv
dv/unit/link/ats_link_pcs_model.sv
dv/unit/link/ats_link_tb.sv
