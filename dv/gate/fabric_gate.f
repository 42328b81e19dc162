// Fabric testbench with FI 0 on its netlist, whose own filelist make gate writes
+define+ATS_FI_HOST_STOP
+define+ATS_FABRIC_GATE_FI=0
-f build/gate/fi/netlist.f
-f rtl/sim/sim_macros.f
-f rtl/fi.f
-f rtl/pe.f
-f dv/checkers/checkers.f
dv/checkers/ats_top_axis_chk.sv
dv/checkers/ats_top_apb_chk.sv
dv/checkers/ats_top_pcs_chk.sv
dv/checkers/ats_top_fi_chk.sv
dv/checkers/ats_top_pe_chk.sv
dv/checkers/ats_top_binds.sv
dv/gate/ats_gate_known_chk.sv
dv/gate/ats_fi_top_gate.sv
dv/gate/ats_fabric_fi_chip_gate.sv
dv/fabric/ats_fabric_if.sv
dv/fabric/ats_fabric_pkg.sv
dv/fabric/ats_fabric_bfm_pkg.sv
dv/fabric/ats_fabric_sb_pkg.sv
dv/fabric/ats_fabric_env_pkg.sv
dv/fabric/ats_fabric_tests_pkg.sv
dv/fabric/ats_fabric_feature_tests_pkg.sv
dv/fabric/ats_fabric_fault_tests_pkg.sv
dv/fabric/ats_fabric_cex_tests_pkg.sv
dv/fabric/ats_fabric_review_tests_pkg.sv
dv/fabric/ats_fabric_session_tests_pkg.sv
dv/fabric/ats_fabric_pe_chip.sv
dv/fabric/tb_fabric.sv
