-f rtl/common/common.f
-f rtl/sim/sim_macros.f
-f dv/checkers/checkers.f
rtl/fi/ats_fi_packer_crc_pkg.sv
rtl/fi/ats_fi_packer_crc_terms.sv
rtl/fi/ats_fi_packer_crc_close.sv
rtl/fi/ats_fi_packer_place.sv
rtl/fi/ats_fi_packer_ring.sv
rtl/fi/ats_fi_packer_close_fifo.sv
rtl/fi/ats_fi_packer_sweep.sv
rtl/fi/ats_fi_packer_write.sv
rtl/fi/ats_fi_packer_lane.sv
rtl/fi/ats_fi_packer.sv
dv/unit/fi_packer/fi_ingress_tb_pkg.sv
dv/unit/fi_packer/fi_slice_monitor.sv
dv/unit/fi_packer/ats_fi_packer_tb.sv
