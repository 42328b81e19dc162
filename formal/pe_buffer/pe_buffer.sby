[tasks]
bmc
reach_release

[options]
mode bmc
depth 22
~bmc: aigsmt none

[engines]
bmc: abc bmc3
~bmc: abc bmc3

[script]
reach_release: read_slang -D REACH_RELEASE --top ats_formal_pe_buffer ats_pkg.sv ats_ram_1rw.sv ats_pe_buffer_write.sv ats_pe_buffer_alloc.sv ats_pe_buffer_group.sv ats_pe_buffer_queues.sv ats_pe_buffer_read_arb.sv ats_fifo_flop.sv ats_ram_1r1w.sv ats_fifo_ram.sv ats_arb_rr.sv ats_pe_buffer_output.sv ats_pe_buffer_mcast_queues.sv ats_pe_buffer_replicate.sv ats_pe_buffer.sv ats_formal_pe_buffer.sv
bmc: read_slang --top ats_formal_pe_buffer ats_pkg.sv ats_ram_1rw.sv ats_pe_buffer_write.sv ats_pe_buffer_alloc.sv ats_pe_buffer_group.sv ats_pe_buffer_queues.sv ats_pe_buffer_read_arb.sv ats_fifo_flop.sv ats_ram_1r1w.sv ats_fifo_ram.sv ats_arb_rr.sv ats_pe_buffer_output.sv ats_pe_buffer_mcast_queues.sv ats_pe_buffer_replicate.sv ats_pe_buffer.sv ats_formal_pe_buffer.sv
prep -top ats_formal_pe_buffer

[files]
../../rtl/common/ats_pkg.sv
../../rtl/common/ats_ram_1rw.sv
../../rtl/pe/ats_pe_buffer_write.sv
../../rtl/pe/ats_pe_buffer_alloc.sv
../../rtl/pe/ats_pe_buffer_group.sv
../../rtl/pe/ats_pe_buffer_queues.sv
../../rtl/pe/ats_pe_buffer_read_arb.sv
../../rtl/common/ats_fifo_flop.sv
../../rtl/common/ats_ram_1r1w.sv
../../rtl/common/ats_fifo_ram.sv
../../rtl/common/ats_arb_rr.sv
../../rtl/pe/ats_pe_buffer_output.sv
../../rtl/pe/ats_pe_buffer_mcast_queues.sv
../../rtl/pe/ats_pe_buffer_replicate.sv
../../rtl/pe/ats_pe_buffer.sv
ats_formal_pe_buffer.sv
