`verilator_config

// Repeated PE blocks
// Kept as classes of their own rather than inlined into the top, which
// takes about a sixth off the C++ of the 64-link build. They are not
// hierarchical blocks, because this Verilator version builds a block with
// parameters again into the design that instantiates it.
no_inline -module "ats_pe_buffer_group"
no_inline -module "ats_pe_buffer_output"
no_inline -module "ats_pe_input"
