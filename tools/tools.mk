# House tool commands

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
NPROC ?= $(shell nproc)

# Tool versions
TOOL_VERSION_COMMANDS := 'gatesyn --version' 'laypnr -version' 'poppy --version' 'eqcheck --version'

# Simulator
# A failed assertion, $error and $fatal each print one of these at the start of a line.
SIM_FAIL_PATTERN := ^(ERROR|FATAL):|\[ProcAssertFail\]
SIM_THREADS ?= 1

# A netlist runs on the kit's cell models with their specify blocks off. The
# test runner sets SIM_NETLIST=1 for a test that reads a netlist.
SIM_NETLIST_OPTIONS := -nospecify
SIM_NETLIST ?= 0

.PHONY: sim-run sim-fail-pattern sim-cache-pattern tool-versions

# SIM_CACHE names a folder where the compiled design is kept, so that later
# runs of the same testbench skip the compile. A run writes it as soon as the
# compile ends.
sim-run:
	@test -n "$(SIM_TOP)" -a -f "$(SIM_FILELIST)" || { echo "sim-run: SIM_TOP and SIM_FILELIST must be set" >&2; exit 2; }
	poppy sim --threads $(SIM_THREADS) $(SIM_OPTIONS) $(if $(filter 1,$(SIM_NETLIST)),$(SIM_NETLIST_OPTIONS)) $(if $(SIM_CACHE),--cache $(SIM_CACHE)) -f $(SIM_FILELIST) --top $(SIM_TOP) --seed $(or $(SIM_SEED),1) $(SIM_PLUSARGS)

# Files that show a finished compile in SIM_CACHE
sim-cache-pattern:
	@printf '%s\n' '*.image'

sim-fail-pattern:
	@printf '%s\n' '$(SIM_FAIL_PATTERN)'

tool-versions:
	@for command in $(TOOL_VERSION_COMMANDS); do printf '%-20s ' "$${command%% *}"; $$command 2>&1 | head -1; done

# Elaboration check
# $(call ELAB_COMMAND,top,filelist,defines,black boxes,trusted files)
# Assertions are dropped by these rules, and the trusted files are the macro
# models, which are read for their ports only.
ELAB_COMMAND = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach name,$(3),-D $(name)) $(foreach name,$(4),--blackbox $(name)) \
  $(foreach name,$(5),--ours $(name)) -f $(2)

# Lines of the check that count as findings even where it exits 0
ELAB_FINDING_PATTERN := ^(Warning|ERROR):

# Synthesis
# $(call SYNTH_COMMAND,top,filelist,sdc,out folder,defines,libraries,parameters,reference folder)
# SYNTH_KEEP names modules that are built once and kept whole in the netlist.
SYNTH_KEEP ?=
SYNTH_COMMAND = gatesyn $(TOOLS_DIR)/synth.tcl $(1) $(2) $(3) $(4) $(NPROC) "$(5)" "$(6)" "$(7)" "$(8)" "$(SYNTH_KEEP)"

# A constraint that could not be applied is only a warning, so it is caught here
SYNTH_FAILURE_PATTERN := ^ERROR:|\[SDC-[0-9]+\]
SYNTH_ESTIMATE_PATTERN := ^Note: \[FLOW-040\]
SYNTH_MISSED_PATTERN := ^Note: \[FLOW-040\].* is missed by

# Layout
# The flow scripts run the router in place of OpenROAD. Every layout setting
# stays in the layout config, so only the program is named here.
PNR_EXE := $(shell command -v laypnr)
PNR_FLOW_OPTIONS = OPENROAD_EXE=$(PNR_EXE)

# Equivalence of a routed netlist with its RTL
# $(call EQUIV_COMMAND,run folder,top,netlist,reference folder,libraries)
EQUIV_COMMAND = bash $(TOOLS_DIR)/equiv.sh $(1) $(2) $(3) $(4) $(NPROC) $(5)

# Equivalence of a mutant of the RTL with the original, for the proved rows
# of the mutant table. The proof runner appends the run folder, top, golden
# and candidate netlists, thread count and time limit in seconds.
MUTANT_EQUIV_COMMAND = bash $(TOOLS_DIR)/mutant_equiv.sh
