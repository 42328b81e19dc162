// PE top testbench on the PE netlist, whose own filelist make gate writes
-f build/gate/pe/netlist.f
-f rtl/sim/sim_macros.f
rtl/common/ats_pkg.sv
dv/checkers/ats_top_axis_chk.sv
dv/checkers/ats_top_apb_chk.sv
dv/checkers/ats_top_pcs_chk.sv
dv/checkers/ats_top_fi_chk.sv
dv/checkers/ats_top_pe_chk.sv
dv/checkers/ats_top_binds.sv
dv/gate/ats_gate_known_chk.sv
dv/gate/ats_pe_top_gate.sv
dv/fabric/ats_fabric_if.sv
dv/pe_top/ats_pe_top_if.sv
dv/fabric/ats_fabric_pkg.sv
dv/fabric/ats_fabric_bfm_pkg.sv
dv/pe_top/ats_pe_top_pkg.sv
dv/pe_top/ats_pe_top_env_pkg.sv
dv/pe_top/ats_pe_top_tests_pkg.sv
dv/pe_top/tb_pe_top.sv
