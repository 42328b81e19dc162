[tasks]
rr_4x4 rr
rr_2x8 rr
bound_4x2 bound
bound_8x4 bound

[options]
mode prove
bound: depth 4

[engines]
rr: abc pdr
bound: smtbmc yices

[script]
rr_4x4: read_slang -G N=4 -G K=4 --top ats_fi_spray_rr_formal ats_fi_spray_alloc.sv ats_fi_spray_rr_formal.sv
rr_2x8: read_slang -G N=2 -G K=8 --top ats_fi_spray_rr_formal ats_fi_spray_alloc.sv ats_fi_spray_rr_formal.sv
bound_4x2: read_slang -G N=4 -G K=2 --top ats_fi_spray_bound_formal ats_fi_spray_alloc.sv ats_fi_spray_queue.sv ats_fi_spray_bound_formal.sv
bound_8x4: read_slang -G N=8 -G K=4 --top ats_fi_spray_bound_formal ats_fi_spray_alloc.sv ats_fi_spray_queue.sv ats_fi_spray_bound_formal.sv
prep

[files]
../../rtl/fi/ats_fi_spray_alloc.sv
../../rtl/fi/ats_fi_spray_queue.sv
ats_fi_spray_rr_formal.sv
ats_fi_spray_bound_formal.sv
