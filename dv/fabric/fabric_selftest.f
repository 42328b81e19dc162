rtl/common/ats_pkg.sv
dv/checkers/ats_top_axis_chk.sv
dv/checkers/ats_top_apb_chk.sv
dv/checkers/ats_top_pcs_chk.sv
dv/fabric/ats_fabric_if.sv
dv/fabric/ats_fabric_pkg.sv
dv/fabric/ats_fabric_bfm_pkg.sv
dv/fabric/ats_fabric_sb_pkg.sv
dv/fabric/ats_fabric_selftest_pkg.sv
dv/fabric/ats_fabric_apb_model.sv
dv/fabric/tb_fabric_selftest.sv
