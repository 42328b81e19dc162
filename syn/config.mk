# Layout settings for ASAP7

export PLATFORM = asap7

# Design
# DESIGN_NAME is the top of the netlist, a shipped top or one unit.
ATS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export DESIGN_NAME ?= ats_pe_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Netlist and constraints
# The netlist comes from synthesis outside the flow, so the flow's own
# synthesis only copies it.
export SYNTH_NETLIST_FILES ?= $(ATS_ROOT)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(ATS_ROOT)/syn/constraints.sdc

# SRAM macros
# Only the macros that the netlist instantiates are read.
ATS_MACROS := $(sort $(shell grep -o -h -E '\<fake(ram|regfile)[A-Za-z0-9_]*' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(ATS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ATS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Macro placement
export MACRO_PLACE_HALO = 10 10
export POST_MACRO_PLACE_TCL = $(ATS_ROOT)/syn/macro_snap.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Port pins
# A unit laid out alone has all of its ports on its edge, and some units have
# more ports than the die edge holds at the default spacing of two tracks.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(ATS_ROOT)/syn/pin_layers.tcl

# Hold repair
export POST_CTS_TCL = $(ATS_ROOT)/syn/hold_repair.tcl
