# Layout settings for ASAP7

export PLATFORM = asap7

# Build
# ATS_BUILD picks the shipped build: pe (ats_pe_top) or fi (ats_fi_top).
ATS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ATS_BUILD ?= pe
ifeq ($(ATS_BUILD),fi)
export DESIGN_NAME = ats_fi_top
else ifeq ($(ATS_BUILD),pe)
export DESIGN_NAME = ats_pe_top
else
$(error ATS_BUILD must be pe or fi, not '$(ATS_BUILD)')
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Netlist and constraints
# The netlist comes from make synth, so the flow's own synthesis is skipped.
export SYNTH_NETLIST_FILES ?= $(ATS_ROOT)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(ATS_ROOT)/syn/constraints.sdc

# SRAM macros
# The list follows the simulation models, one model for each macro.
ATS_MACRO_MODELS := $(addprefix $(ATS_ROOT)/,$(shell grep -v -E '^\s*(#|//|$$)' $(ATS_ROOT)/rtl/sim/sim_macros.f))
ATS_MACROS := $(sort $(shell sed -n -E 's/^\s*module\s+(fake(ram|regfile)[A-Za-z0-9_]*).*/\1/p' $(ATS_MACRO_MODELS)))
export ADDITIONAL_LEFS = $(foreach macro,$(ATS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ATS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
