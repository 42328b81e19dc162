# Antsirabe-PPS checks and builds

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.ONESHELL:
.DEFAULT_GOAL := help

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD := $(ROOT)/build
NPROC := $(shell nproc)

# Builds for lint and elab, as filelist:top, where top * takes every module of
# the filelist's own files in turn. A listed build whose filelist is missing
# fails.
LINT_BUILDS ?= rtl/common/common.f:*

# Shipped builds, checked once their filelist exists and reported until then
SHIPPED_BUILDS := rtl/fi.f:ats_fi_top rtl/pe.f:ats_pe_top

# Design inputs
CHECKERS_FILELIST := dv/checkers/checkers.f
MACRO_FILELIST := rtl/sim/sim_macros.f
MACRO_DEFINE := ATS_ASAP7_MACROS
CLOCK_GATE_MODULES ?=
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
VERILATOR_CHECKER_WAIVERS := rtl/lint/verilator_checkers.vlt
SLANG_OPTIONS := rtl/lint/slang.args

# Macro models and names
MACRO_MODELS := $(shell grep -v -E '^\s*(#|//|$$)' $(MACRO_FILELIST) 2>/dev/null)
MACROS := $(sort $(shell sed -n -E 's/^\s*module\s+(fake(ram|regfile)[A-Za-z0-9_]*).*/\1/p' $(MACRO_MODELS) /dev/null))

# Synthesis inputs
SYNTH_BUILDS ?= $(SHIPPED_BUILDS)
# Units of the PE top that its hierarchical synthesis keeps whole, for
# SYNTH_KEEP='$(PE_SYNTH_UNITS)'
PE_SYNTH_UNITS := ats_link ats_pe_input ats_pe_route_table ats_pe_group_table ats_pe_mcast_allow \
  ats_pe_entry_switch ats_pe_buffer_write ats_pe_buffer_alloc ats_pe_buffer_group ats_pe_buffer_queues \
  ats_pe_buffer_mcast_queues ats_pe_buffer_replicate ats_pe_buffer_read_arb ats_pe_buffer_output \
  ats_pe_class_stat ats_pe_out_sched ats_csr
SYNTH_PARAMETERS ?=
SYNTH_SDC := syn/constraints.sdc
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_CELL_LIBS := $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS := $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

include $(ROOT)/tools/tools.mk

.PHONY: help lint elab test regress long latency ci model formal mutants coverage synth pnr versions clean

help:
	@echo "Targets: lint elab test regress long latency ci synth synth-fi model formal mutants coverage pnr gate versions clean"

# Shell helpers
# modules_of FILELIST lists the modules of the files that a filelist names
# itself. start_job LABEL COMMAND runs a command in the background, at most
# NPROC at a time, with its log in build/TARGET/LABEL.log.
define SHELL_HELPERS
modules_of() {
  grep -v -E '^\s*([-+#]|//|$$)' "$$1" | xargs sed -n -E 's/^\s*module\s+(automatic\s+|static\s+)?([A-Za-z_][A-Za-z0-9_$$]*).*/\2/p'
}
check_entries() {
  missing=0
  for entry in $(LINT_BUILDS); do
    if [ ! -f "$${entry%%:*}" ]; then
      echo "FAIL  $${entry%%:*} is listed in LINT_BUILDS but missing"
      missing=1
    fi
  done
  for entry in $(filter-out $(LINT_BUILDS),$(SHIPPED_BUILDS)); do
    if [ -f "$${entry%%:*}" ]; then
      builds+=("$$entry")
    else
      echo "MISSING  $${entry%%:*} ($${entry#*:}) does not exist yet and was not checked"
    fi
  done
  for entry in $(LINT_BUILDS); do
    [ -f "$${entry%%:*}" ] && builds+=("$$entry")
  done
  return $$missing
}
tops_of() {
  if [ "$${1#*:}" = "*" ]; then modules_of "$${1%%:*}"; else echo "$${1#*:}"; fi
}
start_job() {
  local label=$$1; shift
  while [ $$(jobs -rp | wc -l) -ge $(NPROC) ]; do wait -n || true; done
  (
    log=$(BUILD)/$@/$$label.log
    echo "# $$*" > "$$log"
    if "$$@" >> "$$log" 2>&1; then
      echo "PASS  $$label"
    else
      touch $(BUILD)/$@/$$label.failed
      details=$$(grep -m 5 -E '%(Error|Warning)|error:|warning:|$(ELAB_FINDING_PATTERN)' "$$log" | sed 's/^/      /' || true)
      printf 'FAIL  %s (log build/%s/%s.log)\n%s\n' "$$label" "$@" "$$label" "$$details"
    fi
  ) &
}
endef

# Lint with Verilator and slang
# Libraries are linted without the checkers, whose binds name modules of the
# whole design.
lint:
	@cd $(ROOT)
	$(SHELL_HELPERS)
	rm -rf $(BUILD)/lint
	mkdir -p $(BUILD)/lint
	failures=0
	builds=()
	check_entries || failures=$$((failures + 1))
	libraries="$(foreach file,$(MACRO_MODELS),-v $(file))"
	checkers=""
	if [ -f $(CHECKERS_FILELIST) ]; then checkers="-f $(CHECKERS_FILELIST)"; else echo "MISSING  $(CHECKERS_FILELIST), so no build was linted with its checkers"; fi
	for entry in "$${builds[@]}"; do
	  filelist=$${entry%%:*}
	  name=$$(basename $${filelist%.f})
	  checkers=""
	  [ -f dv/checkers/$$name.f ] && checkers="-f dv/checkers/$$name.f"
	  configs="plain macros"
	  extras="none $${checkers:+checkers}"
	  if [ "$${entry#*:}" = "*" ]; then configs="plain"; extras="none"; fi
	  for top in $$(tops_of "$$entry"); do
	    for config in $$configs; do
	      defines=""
	      [ $$config = macros ] && defines="+define+$(MACRO_DEFINE)"
	      for extra in $$extras; do
	        label=$$name.$$top.$$config
	        files="$$libraries $$defines -f $$filelist"
	        waivers="$(VERILATOR_WAIVERS)"
	        slang_extra=""
	        if [ $$extra = checkers ]; then
	          label=$$label.checkers
	          files="$$files $$checkers"
	          waivers="$$waivers $(VERILATOR_CHECKER_WAIVERS)"
	          # The bind files of both variants are read, and each names modules
	          # of its own variant only. The plain runs still catch unknown modules.
	          slang_extra="--ignore-unknown-modules"
	        fi
	        start_job verilator.$$label verilator --lint-only -Wall $$waivers $$files --top-module $$top
	        start_job slang.$$label slang -f $(SLANG_OPTIONS) $$slang_extra $$files --top $$top
	      done
	    done
	  done
	done
	wait
	failures=$$((failures + $$(ls $(BUILD)/lint | grep -c '\.failed$$' || true)))
	if [ $${#builds[@]} -eq 0 ]; then echo "FAIL  no build to lint"; failures=$$((failures + 1)); fi
	echo "lint: $$(ls $(BUILD)/lint | grep -c '\.log$$' || true) runs, $$failures failure(s)"
	[ $$failures -eq 0 ]

# Elaboration check by the synthesis tool's lint
# A run fails on its exit code or on any line that counts as a finding.
elab:
	@cd $(ROOT)
	$(SHELL_HELPERS)
	rm -rf $(BUILD)/elab
	mkdir -p $(BUILD)/elab
	failures=0
	builds=()
	check_entries || failures=$$((failures + 1))
	judged() {
	  local output status=0
	  output=$$("$$@" 2>&1) || status=$$?
	  printf '%s\n' "$$output"
	  [ $$status -eq 0 ] && ! grep -q -E '$(ELAB_FINDING_PATTERN)' <<< "$$output"
	}
	for entry in "$${builds[@]}"; do
	  filelist=$${entry%%:*}
	  name=$$(basename $${filelist%.f})
	  configs="plain macros"
	  [ "$${entry#*:}" = "*" ] && configs="plain"
	  for top in $$(tops_of "$$entry"); do
	    for config in $$configs; do
	      if [ $$config = macros ]; then
	        start_job $$name.$$top.$$config judged $(call ELAB_COMMAND,$$top,$$filelist,$(MACRO_DEFINE),$(CLOCK_GATE_MODULES) $(MACROS),$(MACRO_MODELS))
	      else
	        start_job $$name.$$top.$$config judged $(call ELAB_COMMAND,$$top,$$filelist,,$(CLOCK_GATE_MODULES) $(MACROS),$(MACRO_MODELS))
	      fi
	    done
	  done
	done
	wait
	failures=$$((failures + $$(ls $(BUILD)/elab | grep -c '\.failed$$' || true)))
	if [ $${#builds[@]} -eq 0 ]; then echo "FAIL  no build to check"; failures=$$((failures + 1)); fi
	echo "elab: $$(ls $(BUILD)/elab | grep -c '\.log$$' || true) runs, $$failures failure(s)"
	[ $$failures -eq 0 ]

# Simulation
# make test runs every test in the simulators of its ci_sims, which is
# Verilator alone unless the test list says otherwise. make regress runs
# every test in every simulator that its line allows, and then the
# gate-level tests of make gate.
TEST_OUT := $(BUILD)/test
COVERAGE ?= 0
test:
	@cd $(ROOT)
	COVERAGE=$(COVERAGE) python3 scripts/run_tests.py --ci -j $(NPROC) --out $(TEST_OUT) $(TEST_ARGS)

regress:
	@cd $(ROOT)
	status=0
	python3 scripts/run_tests.py --sim both -j $(NPROC) --out $(BUILD)/regress $(REGRESS_ARGS) || status=$$?
	$(MAKE) --no-print-directory gate || status=1
	exit $$status

# Long runs that measure the fabric targets, outside CI
LONG_TESTS := dv/fabric/long_tests.list
long:
	@cd $(ROOT)
	python3 scripts/run_tests.py --tests $(LONG_TESTS) --out $(BUILD)/long -j $(NPROC) --build-timeout 7200 $(LONG_ARGS)

# FI credit loop latencies at light load, from the probe bound into each FI
# of the eight-plane fabric
LATENCY_TESTS := dv/fabric/latency_tests.list
latency:
	@cd $(ROOT)
	python3 scripts/run_tests.py --tests $(LATENCY_TESTS) --sim verilator --out $(BUILD)/latency -j $(NPROC)
	python3 scripts/loop_latency.py $(BUILD)/latency/verilator/fabric_latency_*/run.log

# Line and branch coverage of the RTL over the unit and fabric tests in
# Verilator, merged and summed by unit. A unit under the target fails make
# coverage. A CI run with CI_COVERAGE=1 takes its figures from the coverage
# build of make test and fails only where they cannot be read, until every
# unit meets the target (COVERAGE_REQUIRED).
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_REQUIRED ?= 0
coverage:
	@cd $(ROOT)
	rm -rf $(BUILD)/coverage/verilator/*/coverage.dat
	status=0
	COVERAGE=1 python3 scripts/run_tests.py --ci --sim verilator --out $(BUILD)/coverage -j $(NPROC) $(COVERAGE_ARGS) || status=$$?
	python3 scripts/coverage.py --out $(BUILD)/coverage --exclusions $(COVERAGE_EXCLUSIONS) --require-target || status=$$?
	exit $$status

# Continuous integration
# Every step runs, so that one failure does not hide another, except the
# mutants, which need the tests to pass. The proofs take one core each, so
# they run beside the other steps and their log is shown in their turn. The
# closing line of the tests is printed again at the end, even when the
# recipe stops early, so that it is the last line of the run. With
# CI_COVERAGE=1 the Verilator build of the tests is the coverage build and
# the figures are read after the tests. It is off by default, because the
# instrumented builds and runs take the run past the CI time limit.
# A run needs CI_MIN_FREE_GB of free disk: the compiler cache's 5 GB, the
# objects of the largest Verilator builds at once and the compiled fabric
# of the four-state simulator.
CI_COVERAGE ?= 0
CI_MIN_FREE_GB ?= 15
ci:
	@cd $(ROOT)
	status=0
	start=$$SECONDS
	mkdir -p $(BUILD)
	rm -f $(TEST_OUT)/result.txt
	free_space() {
	  df -Pk $(BUILD) | awk 'NR == 2 { printf "%.1f", $$4 / 1048576 }'
	}
	close_run() {
	  echo "== ci ended with status $$status after $$((SECONDS - start)) s, $$(free_space) GB free"
	  if [ -s $(TEST_OUT)/result.txt ]; then
	    cat $(TEST_OUT)/result.txt
	  else
	    echo "ci: the tests left no result"
	    echo "0 passed, 1 failed"
	  fi
	}
	trap 'code=$$?; [ $$code -eq 0 ] || status=1; close_run; exit $$status' EXIT
	if awk -v free="$$(free_space)" -v need=$(CI_MIN_FREE_GB) 'BEGIN { exit !(free < need) }'; then
	  echo "ci: FAIL  $$(free_space) GB free in $(BUILD), and a run needs $(CI_MIN_FREE_GB) GB"
	  status=1
	  exit 1
	fi
	$(MAKE) --no-print-directory formal > $(BUILD)/formal.log 2>&1 &
	formal=$$!
	show_formal() {
	  local result=0
	  wait $$formal || result=$$?
	  cat $(BUILD)/formal.log
	  return $$result
	}
	step() {
	  local name=$$1 begin=$$SECONDS result=0
	  shift
	  echo "== $$name"
	  "$$@" || result=$$?
	  echo "== $$name ended with status $$result after $$((SECONDS - begin)) s, $$(free_space) GB free"
	  [ $$result -eq 0 ] || status=1
	  return $$result
	}
	step lint $(MAKE) --no-print-directory lint || true
	tests=0
	step test $(MAKE) --no-print-directory test COVERAGE=$(CI_COVERAGE) || tests=1
	step elab $(MAKE) --no-print-directory elab || true
	if [ "$(CI_COVERAGE)" = 1 ]; then
	  step coverage python3 scripts/coverage.py --out $(TEST_OUT) --exclusions $(COVERAGE_EXCLUSIONS) \
	    $(if $(filter 1,$(COVERAGE_REQUIRED)),--require-target) || true
	else
	  echo "== coverage not measured in this run (CI_COVERAGE=0); make coverage measures it"
	fi
	step formal show_formal || true
	if [ $$tests -eq 0 ]; then
	  step mutants $(MAKE) --no-print-directory mutants MUTANT_ARGS="--no-baseline" || true
	else
	  echo "== mutants not run, because the tests failed"
	fi
	exit $$status

# Synthesis of each shipped build
synth:
	@cd $(ROOT)
	if [ ! -d "$(PLATFORM_DIR)/lib/NLDM" ]; then echo "FAIL  ASAP7 platform not found at '$(PLATFORM_DIR)' (set FLOW_HOME or PLATFORM_DIR)"; exit 1; fi
	if [ $(words $(SYNTH_CELL_LIBS)) -ne 5 ]; then echo "FAIL  expected 5 slow-corner cell libraries, found: $(SYNTH_CELL_LIBS)"; exit 1; fi
	for lib in $(SYNTH_MACRO_LIBS); do [ -f $$lib ] || { echo "FAIL  macro library $$lib not found"; exit 1; }; done
	failures=0
	for entry in $(SYNTH_BUILDS); do
	  filelist=$${entry%%:*}
	  top=$${entry#*:}
	  out=$(BUILD)/synth/$$top
	  if [ ! -f $$filelist ]; then echo "FAIL  $$top: $$filelist is missing"; failures=$$((failures + 1)); continue; fi
	  rm -rf $$out
	  mkdir -p $$out
	  echo "synth $$top from $$filelist"
	  start=$$SECONDS
	  $(call SYNTH_COMMAND,$$top,$$filelist,$(SYNTH_SDC),$$out,$(MACRO_DEFINE),$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),$(SYNTH_PARAMETERS)) > $$out/synth.log 2>&1 && status=0 || status=$$?
	  area=$$(sed -n -E 's/^area ([0-9.]+)$$/\1/p' $$out/summary.txt 2>/dev/null || true)
	  slack=$$(sed -n -E 's/^worst_slack (-?[0-9.]+)$$/\1/p' $$out/summary.txt 2>/dev/null || true)
	  grep -E '$(SYNTH_ESTIMATE_PATTERN)' $$out/synth.log | sed 's/^/      /' || true
	  if [ $$status -ne 0 ] || grep -q -E '$(SYNTH_FAILURE_PATTERN)' $$out/synth.log; then
	    echo "FAIL  $$top: synthesis failed (log build/synth/$$top/synth.log)"
	    grep -E '$(SYNTH_FAILURE_PATTERN)' $$out/synth.log | head -5 | sed 's/^/      /' || true
	    failures=$$((failures + 1))
	  elif [ -z "$$area" ] || [ -z "$$slack" ]; then
	    echo "FAIL  $$top: no area or worst slack in build/synth/$$top/summary.txt"
	    failures=$$((failures + 1))
	  elif grep -q -E '$(SYNTH_MISSED_PATTERN)' $$out/synth.log || [ "$${slack#-}" != "$$slack" ]; then
	    echo "FAIL  $$top: area $$area um2, worst slack $$slack ps, clock missed ($$((SECONDS - start)) s)"
	    failures=$$((failures + 1))
	  else
	    echo "PASS  $$top: area $$area um2, worst slack $$slack ps ($$((SECONDS - start)) s)"
	  fi
	done
	echo "synth: $$failures failure(s)"
	[ $$failures -eq 0 ]

# Whole FI chip, each unit built once and kept whole, so the top is timed
# across their ports. Set FI_VOQ_CELLS for the buffer size.
FI_VOQ_CELLS ?= 1024
FI_SYNTH_UNITS := ats_csr ats_fi_packer ats_fi_voq_bm ats_fi_voq_sched ats_fi_spray ats_link \
  ats_fi_entry_rx ats_fi_entry_tx ats_fi_session ats_fi_egress ats_fi_credit_sched
.PHONY: synth-fi
synth-fi:
	@$(MAKE) --no-print-directory synth SYNTH_BUILDS=rtl/fi.f:ats_fi_top \
	  SYNTH_PARAMETERS="VOQ_CELLS=$(FI_VOQ_CELLS)" SYNTH_KEEP="$(FI_SYNTH_UNITS)"

# Model checking and formal proofs
model formal:
	@cd $(ROOT)
	if [ ! -f $@/run.sh ]; then echo "$@: $@/run.sh is missing, so nothing was run"; exit 1; fi
	bash $@/run.sh

# Deliberate test bugs of dv/mutants/mutants.tsv, each in a copy of the RTL,
# every row in CI. Survivors that are waived or still open are listed with
# their reasons in MUTANT_SURVIVORS, and a row listed as proved runs its
# proof of equivalence from formal/mutants in place of its tests.
MUTANT_SURVIVORS := dv/mutants/survivors.tsv
mutants:
	@cd $(ROOT)
	python3 scripts/mutants.py run -j $(NPROC) --survivors $(MUTANT_SURVIVORS) \
	  --checker "$(MUTANT_EQUIV_COMMAND)" $(MUTANT_ARGS)

# Layout, unit by unit, at the make pnr size set of ats_pkg
# Each entry is name:filelist:top:parameters, with the parameters joined by
# commas. A unit is synthesized, placed and routed by the OpenROAD flow scripts
# with syn/config.mk and syn/constraints.sdc, judged at both corners, and its
# routed netlist is proved equal to its RTL. The unit PNR_GATE_UNIT also runs
# one of its tests on its synthesized netlist, started from unknown values.
# The VOQ buffer manager, egress, PE buffer and PE ingress are laid out by
# their submodules, each at the parameters its parent gives it at the layout
# size. A submodule with one copy per link, output, port or cell column is
# laid out once, and the cell buffer by one of its sixteen columns.
PNR_UNITS ?= \
  fi_reseq:syn/synth_fi_reseq.f:ats_fi_reseq:NUM_FI=64,NUM_PLANES=8,EGRESS_CELLS=4096 \
  fi_packer:rtl/fi.f:ats_fi_packer:NUM_FI=64 \
  fi_voq_sched:rtl/fi.f:ats_fi_voq_sched:NUM_FI=64,NUM_PLANES=8,VOQ_CELLS=1024 \
  fi_voq_bm_queues:rtl/fi.f:ats_fi_voq_bm_queues:NUM_FI=64,VOQ_CELLS=1024,NUM_QUEUES=520 \
  fi_spray:rtl/fi.f:ats_fi_spray:NUM_FI=64 \
  pe_buffer_mcast_queues:rtl/pe.f:ats_pe_buffer_mcast_queues:NUM_OUTPUTS=16,DEPTH=8,COUNT_WIDTH=11 \
  fi_egress_write:rtl/fi.f:ats_fi_egress_write:NUM_FI=64,NUM_PLANES=8 \
  fi_egress_pack:rtl/fi.f:ats_fi_egress_pack:PORT=0 \
  csr_fi:syn/synth_csr.f:ats_csr:IS_PE=0,NUM_FI=64,NUM_PLANES=8,VOQ_CELLS=1024 \
  csr_pe:syn/synth_csr.f:ats_csr:IS_PE=1,NUM_LINKS=16,PE_CELLS=1024 \
  fi_credit_sched:syn/synth_fi_credit_sched.f:ats_fi_credit_sched:NUM_FI=64 \
  pe_entry_switch:rtl/pe.f:ats_pe_entry_switch:NUM_LINKS=16 \
  fi_egress_alloc:rtl/fi.f:ats_fi_egress_alloc:EGRESS_CELLS=4096 \
  fi_egress_queue:rtl/fi.f:ats_fi_egress_queue:EGRESS_CELLS=4096 \
  pe_buffer_queues:rtl/pe.f:ats_pe_buffer_queues:NUM_OUTPUTS=16,LANES=2,PTR_WIDTH=10,COUNT_WIDTH=11,QUEUES_PER_OUTPUT=16,QUEUE_INDEX_WIDTH=4 \
  fi_egress_reasm:rtl/fi.f:ats_fi_egress_reasm:NUM_FI=64,NUM_PLANES=8,EGRESS_CELLS=4096 \
  pe_buffer_group:rtl/pe.f:ats_pe_buffer_group:LANES=2,PORT_WIDTH=1,GROUP_INDEX_WIDTH=4,ROWS=64,ROW_WIDTH=6,PTR_WIDTH=10 \
  fi_voq_bm_pool:rtl/fi.f:ats_fi_voq_bm_pool:VOQ_CELLS=1024,COUNT_WIDTH=9 \
  pe_buffer_alloc:rtl/pe.f:ats_pe_buffer_alloc:CELL_GROUPS=16,LANES=2,ROWS=64,GROUP_INDEX_WIDTH=4,ROW_WIDTH=6,FREE_COUNT_WIDTH=7,STAGES=1,AHEAD=0,PORT_WIDTH=1 \
  pe_buffer_write:rtl/pe.f:ats_pe_buffer_write:NUM_LINKS=16,LANES=2,CELL_GROUPS=16,GROUP_INDEX_WIDTH=4,ROW_WIDTH=6,PTR_WIDTH=10,OPENS_WIDTH=4,PHASE_WIDTH=3,OUTPUT_INDEX_WIDTH=4 \
  fi_voq_bm_column:rtl/fi.f:ats_fi_voq_bm_column:VOQ_CELLS=1024,BANKS=8,WRITE_QUEUE_DEPTH=2 \
  pe_class_stat:rtl/pe.f:ats_pe_class_stat:NUM_LINKS=16 \
  pe_buffer_output:rtl/pe.f:ats_pe_buffer_output:CELL_GROUPS=16,GROUP_INDEX_WIDTH=4,ROW_WIDTH=6,PTR_WIDTH=10,QUEUES_PER_OUTPUT=16,QUEUE_INDEX_WIDTH=4,COUNT_WIDTH=11 \
  link:syn/synth_link.f:ats_link: \
  pe_buffer_replicate:rtl/pe.f:ats_pe_buffer_replicate:NUM_LINKS=16,LANES=2,PTR_WIDTH=10,QUEUE_DEPTH=8,LANE_SEGMENTS=528,OPENS_WIDTH=4 \
  fi_entry_rx:syn/synth_fi_entry.f:ats_fi_entry_rx:NUM_FI=64,NUM_PLANES=8 \
  pe_input:rtl/pe.f:ats_pe_input:NUM_LINKS=16,LINK_INDEX=0 \
  pe_mcast_allow:rtl/pe.f:ats_pe_mcast_allow:NUM_LINKS=16,PE_CELLS=1024 \
  fi_session:syn/synth_fi_session.f:ats_fi_session:NUM_FI=64,NUM_PLANES=8 \
  pe_group_table:rtl/pe.f:ats_pe_group_table: \
  pe_out_sched:rtl/pe.f:ats_pe_out_sched:NUM_LINKS=16 \
  fi_entry_tx:syn/synth_fi_entry.f:ats_fi_entry_tx:NUM_FI=64,NUM_PLANES=8 \
  pe_buffer_read_arb:rtl/pe.f:ats_pe_buffer_read_arb:NUM_OUTPUTS=16,LANES=2,CELL_GROUPS=16,ROW_WIDTH=6,GROUP_INDEX_WIDTH=4,STAGES=1,PHASE_WIDTH=3 \
  fi_egress_account:rtl/fi.f:ats_fi_egress_account:EGRESS_CELLS=4096 \
  fi_egress_walk:rtl/fi.f:ats_fi_egress_walk: \
  pe_route_table:rtl/pe.f:ats_pe_route_table:NUM_LINKS=16 \
  fi_egress_read_arb:rtl/fi.f:ats_fi_egress_read_arb: \
  $(PNR_FAILING_UNITS)

# Units that do not yet pass, last in the list so that the others run first.
# The whole cell buffer and the egress cell buffer each hold 128 SRAM macros,
# and their clock trees reach the registers and macros 700 to 1,100 ps after
# the ports, so hold from the inputs and setup to the outputs are missed
# (timing closure note, section Units not laid out). Until they pass, make
# pnr fails on them.
PNR_FAILING_UNITS := \
  fi_voq_bm_cellbuf:rtl/fi.f:ats_fi_voq_bm_cellbuf:VOQ_CELLS=1024,NUM_PLANES=8,BANKS=8,WRITE_QUEUE_DEPTH=2 \
  fi_egress_buffer:rtl/fi.f:ats_fi_egress_buffer:EGRESS_CELLS=4096
PNR_CORES ?= $(NPROC)
PNR_CORNERS := WC BC
PNR_GATE_UNIT ?= link
PNR_GATE_FILELIST := dv/gate/ats_link_gate_tb.f
PNR_GATE_TOP := ats_link_tb
PNR_GATE_PLUSARGS := +test=cells +seed=1
PNR_CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
PNR_FLOW = env MAKEFLAGS= MFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  NUM_CORES=$(PNR_CORES) $(PNR_FLOW_OPTIONS)

pnr:
	@cd $(ROOT)
	if [ ! -f "$(FLOW_HOME)/Makefile" ]; then echo "FAIL  OpenROAD flow scripts not found at '$(FLOW_HOME)' (set FLOW_HOME)"; exit 1; fi
	if [ -z "$(PNR_EXE)" ]; then echo "FAIL  the router is not installed"; exit 1; fi
	if [ $(words $(SYNTH_CELL_LIBS)) -ne 5 ]; then echo "FAIL  expected 5 slow-corner cell libraries, found: $(SYNTH_CELL_LIBS)"; exit 1; fi
	mkdir -p $(BUILD)/pnr
	results=$(BUILD)/pnr/results.txt
	printf '%-18s %-8s %-8s %-8s %s\n' unit synth layout equiv gate > $$results
	failures=0
	for entry in $(PNR_UNITS); do
	  IFS=: read -r name filelist top parameters <<< "$$entry"
	  parameters=$${parameters//,/ }
	  out=$(BUILD)/pnr/$$name
	  synth=FAIL layout=FAIL equiv=FAIL gate=-
	  rm -rf $$out
	  mkdir -p $$out
	  start=$$SECONDS

	  # Synthesis
	  echo "pnr $$name: synthesis of $$top $${parameters:+($$parameters)}"
	  status=0
	  $(call SYNTH_COMMAND,$$top,$$filelist,$(SYNTH_SDC),$$out/synth,$(MACRO_DEFINE),$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),$$parameters,$$out/reference) > $$out/synth.log 2>&1 || status=$$?
	  if [ $$status -ne 0 ] || grep -q -E '$(SYNTH_FAILURE_PATTERN)' $$out/synth.log || [ ! -f $$out/synth/$$top.v ]; then
	    echo "FAIL  $$name synthesis (log build/pnr/$$name/synth.log)"
	  else
	    synth=PASS
	    grep -E '$(SYNTH_ESTIMATE_PATTERN)' $$out/synth.log | sed 's/^/      /' || true

	    # Layout and sign-off figures
	    echo "pnr $$name: layout with $(PNR_CORES) cores"
	    flow="$(PNR_FLOW) DESIGN_NAME=$$top SYNTH_NETLIST_FILES=$$out/synth/$$top.v WORK_HOME=$$out/flow"
	    status=0
	    /usr/bin/time -f '%e %M' -o $$out/flow_time.txt $$flow > $$out/flow.log 2>&1 || status=$$?
	    if [ $$status -eq 0 ]; then
	      $$flow run RUN_SCRIPT=$(ROOT)/syn/signoff.tcl > $$out/signoff.log 2>&1 || status=$$?
	    fi
	    [ $$status -eq 0 ] || echo "FAIL  $$name layout flow stopped (log build/pnr/$$name/flow.log)"
	    if python3 scripts/layout_check.py --flow $$out/flow --design $$top --name $$name --corners $(PNR_CORNERS) \
	        --time $$out/flow_time.txt --summary $$out/layout.json && [ $$status -eq 0 ]; then
	      layout=PASS
	    fi

	    # Equivalence of the routed netlist
	    routed=$$out/flow/results/asap7/$$top/base/6_final.v
	    if [ -f $$routed ]; then
	      echo "pnr $$name: equivalence of the routed netlist"
	      if $(call EQUIV_COMMAND,$$out/equiv,$$top,$$routed,$$out/reference,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) > $$out/equiv.log 2>&1; then
	        equiv=PASS
	        echo "PASS  $$name equivalence"
	      else
	        echo "FAIL  $$name equivalence ($$(tail -1 $$out/equiv.log), log build/pnr/$$name/equiv.log)"
	      fi
	    else
	      echo "FAIL  $$name equivalence: no routed netlist"
	    fi

	    # Gate-level test from unknown values
	    if [ "$$name" = "$(PNR_GATE_UNIT)" ]; then
	      gate=FAIL
	      echo "pnr $$name: gate-level test of the synthesized netlist"
	      { for model in $(PNR_CELL_MODELS); do echo "-v $$model"; done; echo "$$out/synth/$$top.v"; echo "-f $(PNR_GATE_FILELIST)"; } > $$out/gate.f
	      status=0
	      $(MAKE) --no-print-directory -f tools/tools.mk sim-run SIM_TOP=$(PNR_GATE_TOP) SIM_FILELIST=$$out/gate.f \
	        SIM_PLUSARGS="$(PNR_GATE_PLUSARGS)" SIM_OPTIONS="$(SIM_NETLIST_OPTIONS)" > $$out/gate.log 2>&1 || status=$$?
	      if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$out/gate.log && ! grep -q -E '$(SIM_FAIL_PATTERN)' $$out/gate.log; then
	        gate=PASS
	        echo "PASS  $$name gate-level test"
	        grep -E 'control outputs known' $$out/gate.log | sed 's/^/      /' || true
	      else
	        echo "FAIL  $$name gate-level test (log build/pnr/$$name/gate.log)"
	      fi
	    fi
	  fi
	  printf '%-18s %-8s %-8s %-8s %s\n' $$name $$synth $$layout $$equiv $$gate >> $$results
	  echo "pnr $$name: done in $$((SECONDS - start)) s"
	  [ $$synth$$layout$$equiv = PASSPASSPASS ] && [ $$gate != FAIL ] || failures=$$((failures + 1))
	done
	cat $$results
	python3 scripts/layout_report.py $$results --corners $(PNR_CORNERS) || failures=$$((failures > 0 ? failures : 1))
	echo "pnr: $$failures unit(s) failed"
	[ $$failures -eq 0 ]

# Gate-level tests of both chips
# Each chip is synthesized at its testbench's size, and its netlist, with the
# top renamed so that it can stand beside the RTL of the other chips, runs the
# tests of GATE_TESTS from unknown values in the four-state simulator. Each
# entry of GATE_CHIPS is name:filelist:top:parameters, with the parameters
# joined by commas.
GATE_TESTS := dv/gate/gate_tests.list
GATE_CHIPS ?= \
  pe:rtl/pe.f:ats_pe_top:NUM_LINKS=4,PE_CELLS=256 \
  fi:rtl/fi.f:ats_fi_top:NUM_FI=4,NUM_PLANES=4,VOQ_CELLS=1024,EGRESS_CELLS=4096
GATE_JOBS ?= 2

.PHONY: gate
gate:
	@cd $(ROOT)
	failures=0
	for entry in $(GATE_CHIPS); do
	  IFS=: read -r name filelist top parameters <<< "$$entry"
	  parameters=$${parameters//,/ }
	  out=$(BUILD)/gate/$$name
	  rm -rf $$out
	  mkdir -p $$out
	  start=$$SECONDS

	  # Synthesis at the testbench size
	  echo "gate $$name: synthesis of $$top ($$parameters)"
	  status=0
	  /usr/bin/time -f '%e %M' -o $$out/synth_time.txt \
	    $(call SYNTH_COMMAND,$$top,$$filelist,$(SYNTH_SDC),$$out,$(MACRO_DEFINE),$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),$$parameters) > $$out/synth.log 2>&1 || status=$$?
	  if [ $$status -ne 0 ] || grep -q -E '$(SYNTH_FAILURE_PATTERN)' $$out/synth.log || [ ! -f $$out/$$top.v ]; then
	    echo "FAIL  $$name synthesis (log build/gate/$$name/synth.log)"
	    failures=$$((failures + 1))
	    continue
	  fi
	  read -r seconds kilobytes < $$out/synth_time.txt
	  echo "      $$(sed -n -E 's/^worst_slack (.*)/worst slack \1 ps/p' $$out/summary.txt), $$seconds s, $$((kilobytes / 1024)) MB"
	  grep -E '$(SYNTH_ESTIMATE_PATTERN)' $$out/synth.log | sed 's/^/      /' || true

	  # Rename the top and list the netlist with the cell models
	  sed '0,/^module '$$top'(/s//module '$$top'_netlist(/' $$out/$$top.v > $$out/$${top}_netlist.v
	  rm $$out/$$top.v
	  grep -q "^module $${top}_netlist(" $$out/$${top}_netlist.v || { echo "FAIL  $$name: module $$top not found in the netlist"; failures=$$((failures + 1)); continue; }
	  { for model in $(PNR_CELL_MODELS); do echo "-v $$model"; done; echo "$$out/$${top}_netlist.v"; } > $$out/netlist.f
	  echo "gate $$name: netlist ready in $$((SECONDS - start)) s"
	done
	status=0
	python3 scripts/run_tests.py --tests $(GATE_TESTS) --sim sim -j $(GATE_JOBS) --out $(BUILD)/gate/test $(GATE_ARGS) || status=$$?
	[ $$failures -eq 0 ] && [ $$status -eq 0 ]

versions: tool-versions
	@verilator --version
	slang --version | head -1

clean:
	rm -rf $(BUILD)
