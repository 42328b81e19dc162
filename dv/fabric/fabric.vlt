`verilator_config

// Chip libraries
// Each chip shell is compiled once and linked into every instance. The
// shells have no parameters, because this Verilator version compiles a
// parameterized block again into the design that instantiates it.
hier_block -module "ats_fabric_fi_chip"
hier_block -module "ats_fabric_pe_chip"
