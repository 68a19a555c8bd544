# Olifants-BPU build

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

TOP ?= ol_bpu
FILELIST ?= rtl/ol_bpu.f
WAIVERS := rtl/lint/waivers.vlt
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

# Lint settings
# A slang warning is waived by a -Wno-<name> entry here, each with its reason on the line above.
SLANG_FLAGS := -Wextra -Werror

# Compiler cache
# The cache is kept in the build folder so that it works with an empty HOME, and paths are hashed
# relative to the work tree so that the copies made for mutants share its entries.
CCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# Simulation settings shared by every test
# A test that needs delays or events in SystemVerilog adds --timing to its own flags. Under a
# parallel make the C++ build takes its jobs from the make job server instead of its own -j.
VERILATOR ?= verilator
SIM_SEED ?= 1
VERILATOR_BUILD_JOBS := $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS))
SIM_CXX_OPT ?= -O2
VERILATOR_SIM_FLAGS = --assert --x-assign unique --x-initial unique -O2 --threads 1 \
  --build $(VERILATOR_BUILD_JOBS) -CFLAGS $(SIM_CXX_OPT) $(WAIVERS) \
  $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

# Build unit testbenches without optimization
# Their long initial blocks compile about three times faster than at -O2, and most runs take
# seconds. A unit whose run takes longer sets -O1 in its own fragment.
test-unit-%: SIM_CXX_OPT := -O0

# Verilate one test: $(call verilate,<build folder>,<top module>,<sources and flags>)
verilate = mkdir -p $(1) && $(VERILATE_ENV) $(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(1) --top-module $(2) $(3)

# Test fragments
# Each unit testbench has dv/unit/<name>/unit.mk and the top-level harness has dv/tb/top.mk.
# A fragment defines its own target, test-unit-<name> or test-top, which builds and runs its
# tests and exits non-zero on any failure, and adds that target to TEST_TARGETS:
#   TEST_TARGETS += test-unit-ftq
#   .PHONY: test-unit-ftq
#   test-unit-ftq:
#   	$(call verilate,$(BUILD_DIR)/unit/ftq,tb_ftq,--binary -f $(FILELIST) dv/unit/ftq/tb_ftq.sv)
#   	$(BUILD_DIR)/unit/ftq/Vtb_ftq $(SIM_RUN_FLAGS)
TEST_TARGETS :=
PROG_BUILD := $(BUILD_DIR)/sw
include dv/tests/cases/programs.mk
-include $(sort $(wildcard dv/unit/*/unit.mk)) $(wildcard dv/tb/top.mk)

.PHONY: help lint elab test mutants clean

help:
	@echo "Targets:"
	@echo "  lint     Verilator -Wall and slang on $(FILELIST), top $(TOP)"
	@echo "  elab     Yosys elaboration, fails on latches, loops, undriven or multiply driven nets"
	@echo "  test     every unit and top-level test, instrumented: $(or $(TEST_TARGETS),none defined yet)"
	@echo "  coverage line, branch and cover-point report of the last make test of these sources"
	@echo "  mutants  apply each mutant of dv/mutants/mutants.tsv to a copy and run its test"
	@echo "  formal   SymbiYosys proofs of the update queue, its progress bound and the FTQ, tasks of dv/formal/*.sby"
	@echo "  synth    ASAP7 synthesis of $(TOP) and timing at the WC and BC corners"
	@echo "  synth-units  ASAP7 synthesis and timing of each unit of SYNTH_UNITS alone, cells by unit"
	@echo "  synth-paths  worst paths from the registers and macros of PATHS_FROM, on the netlist of make synth"
	@echo "  pnr      ASAP7 layout: each unit of PNR_UNITS hardened, then the top (hours, outside CI)"
	@echo "  pnr-unit-<unit>  harden one unit from syn/<unit>/config.mk"
	@echo "  pnr-synth-<unit>  time one block's netlist of make budgets against its SDC, before placement"
	@echo "  pnr-table  table of the layout reports under $(PNR_DIR)"
	@echo "  budgets  block and top netlists, their hierarchical timing and the SDC of each block of PNR_UNITS"
	@echo "  hier-netlist  block netlists and the top netlist with the blocks as black boxes, in $(HIER_NETLIST_DIR)"
	@echo "  gate     reset check and unit test of each synthesized unit of GATE_UNITS against its RTL (outside CI)"
	@echo "  gate-<unit>  the same for one unit"
	@echo "  gate-top  one harness case on the netlist of the whole design, blocks under the top, against the RTL"
	@echo "  gate-bpu  reset check of that netlist in Icarus"
	@echo "  clean    remove $(BUILD_DIR)/"

$(FILELIST):
	@echo "error: file list $(FILELIST) is missing" >&2
	@exit 1

lint: $(FILELIST)
	@echo "lint: verilator -Wall on $(FILELIST), top $(TOP)"
	@start=$$(date +%s); \
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(FILELIST) --top-module $(TOP); \
	echo "lint: verilator passed in $$(( $$(date +%s) - start )) s"
	@echo "lint: slang on $(FILELIST), top $(TOP)"
	@start=$$(date +%s); slang $(SLANG_FLAGS) -f $(FILELIST) --top $(TOP); \
	echo "lint: slang passed in $$(( $$(date +%s) - start )) s"
	@echo "lint: passed"

elab: $(FILELIST)
	@mkdir -p $(BUILD_DIR)/elab
	@start=$$(date +%s); \
	TMPDIR=/tmp ELAB_TOP=$(TOP) ELAB_FILELIST=$(FILELIST) ELAB_DIR=$(BUILD_DIR)/elab \
	  yosys -q -l $(BUILD_DIR)/elab/yosys.log -c syn/elab.tcl; \
	echo "elab: run time $$(( $$(date +%s) - start )) s"

# Run every test group side by side under one job budget, keep going past a failure and fail
# when none is defined
# Every build is instrumented for coverage (dv/coverage/coverage.mk), so make coverage reads the
# data of these very runs. The group on the top-level harness starts first, as its build and runs
# are the longest. Each group prints its result and time, and the verdict is read from those lines.
TEST_LOG := $(BUILD_DIR)/test.log
SUBMAKE_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))

# Stop a recipe that calls make under make -n, which would otherwise run it and delete the data
DRY_RUN = $(if $(findstring n,$(firstword -$(MAKEFLAGS))),echo "$@: not run under make -n"; exit 0;)

test: $(FILELIST)
	@$(DRY_RUN) if [ -z "$(TEST_GROUPS)" ]; then echo "test: no test target is defined" >&2; exit 1; fi; \
	start=$$(date +%s); sources=$$($(TEST_SOURCES_SUM)); failed=""; \
	rm -rf $(TEST_STAMP) $(COVERAGE_DATA); mkdir -p $(COVERAGE_DATA) $(TEST_BUILD); \
	{ cat $(FILELIST); echo dv/coverage/ol_cover.sv; } > $(COVERAGE_FILELIST); \
	echo "test: running $(TEST_GROUPS), $(JOBS) jobs at a time, log in $(TEST_LOG)"; \
	$(MAKE) --no-print-directory -k $(SUBMAKE_JOBS) --output-sync=target $(TEST_GROUP_RUNS) \
	  2>&1 | tee $(TEST_LOG) || true; \
	for group in $(TEST_GROUPS); do \
	  grep -q "^test: $$group passed in " $(TEST_LOG) || failed="$$failed $$group"; \
	done; \
	if [ "$$($(TEST_SOURCES_SUM))" != "$$sources" ]; then failed="$$failed sources"; \
	  echo "test: the sources changed during the run, so the results mix versions" >&2; fi; \
	echo "$$sources $$([ -z "$$failed" ] && echo passed || echo failed)" > $(TEST_STAMP); \
	grep -hE "^test: \S+ (passed|FAILED) in " $(TEST_LOG) | sort -k5 -n -r | head -n 3 | \
	  sed 's/^test: /test: longest group: /'; \
	sed -nE 's/^\S+: \[[0-9]+\/[0-9]+\] (.*) \(([0-9]+) s\)$$/\2 \1/p' $(TEST_LOG) | sort -n -r | \
	  head -n 3 | sed -E 's/^([0-9]+) (.*)/test: longest case: \2 in \1 s/'; \
	echo "test: run time $$(( $$(date +%s) - start )) s"; \
	if [ -n "$$failed" ]; then echo "test: FAILED:$$failed"; exit 1; fi; \
	echo "test: all $(words $(TEST_GROUPS)) test groups passed"

mutants:
	scripts/mutants.sh run

# CI stages
# .ci/run runs each stage in a make of its own, which prints its output with the stage name in
# front, and writes its result, time and end time to $(CI_DIR)/<stage>.result. The mutant stage
# runs outside any job server, as make mutants alone would, on CI_MUTANT_JOBS rows of two jobs
# each. A row's make that found the job server through mutants.sh stopped with "wait: No child
# processes".
CI_STAGES := lint test elab formal mutants coverage
CI_DIR := $(BUILD_DIR)/ci
CI_MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 2 : 1 )))

.PHONY: $(addprefix ci-,$(CI_STAGES))

$(addprefix ci-,$(CI_STAGES)): ci-%:
	@mkdir -p $(CI_DIR); rm -f $(CI_DIR)/$*.result; start=$$(date +%s); \
	echo "ci: make $* started, log in $(CI_DIR)/$*.log"; \
	if $(if $(filter mutants,$*),MAKEFLAGS= MUTANT_JOBS=$(CI_MUTANT_JOBS)) $(MAKE) --no-print-directory $* \
	  2>&1 | tee $(CI_DIR)/$*.log | sed -u 's/^/[$*] /'; then result=passed; else result=FAILED; fi; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$result $$seconds $$(date +%s)" > $(CI_DIR)/$*.result; \
	echo "ci: make $* $$result in $$seconds s"

clean:
	rm -rf $(BUILD_DIR)

# ASAP7 reference flow
# Both targets call the OpenROAD flow in FLOW_HOME with syn/config.mk and syn/constraint.sdc.
# ABC hangs when TERM is unset or dumb, so the flow gets xterm in that case.
FLOW_TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)
ORFS = TERM=$(FLOW_TERM) TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk RTL_FILELIST=$(abspath $(FILELIST)) NUM_CORES=$(JOBS)
ORFS_TIMING = run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing
SYNTH_DIR := $(BUILD_DIR)/synth
UNITS_DIR := $(SYNTH_DIR)/units
# Sections that every timing report must hold
REPORT_SECTIONS := "Constraints of" "Corner WC" "Corner BC" "worst setup slack" "worst hold slack" \
  "between registers and macros" "Standard cells" "Result:"
check_report = for section in $(REPORT_SECTIONS); do \
  grep -q "$$section" $(1) || { echo "error: $(1) has no \"$$section\" section" >&2; exit 1; }; done
SYNTH_UNITS ?= ol_ctl ol_pred ol_ubtb ol_btb ol_tage ol_sc_loop ol_ittage ol_ras ol_hist \
  ol_backend_reg ol_ftq ol_predec ol_ibuf ol_lpbuf ol_update

.PHONY: synth synth-units flow-home

flow-home:
	@test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME must name the OpenROAD flow folder" >&2; exit 1; }

# Synthesize the whole design and time the netlist
synth: $(FILELIST) flow-home
	@rm -rf $(SYNTH_DIR)/flow && mkdir -p $(SYNTH_DIR)/flow
	@start=$$(date +%s); log=$(SYNTH_DIR)/flow.log; \
	echo "synth: Yosys on $(TOP) through the flow, log in $$log"; \
	$(ORFS) WORK_HOME=$(abspath $(SYNTH_DIR)/flow) DESIGN_NAME=$(TOP) synth > $$log 2>&1 || \
	  { tail -n 30 $$log >&2; echo "synth: synthesis failed" >&2; exit 1; }; \
	echo "synth: timing at the WC and BC corners"; \
	$(ORFS) WORK_HOME=$(abspath $(SYNTH_DIR)/flow) DESIGN_NAME=$(TOP) $(ORFS_TIMING) \
	  TIMING_STAGE=synth TIMING_REPORT=$(abspath $(SYNTH_DIR))/report.txt >> $$log 2>&1 || \
	  { tail -n 30 $$log >&2; echo "synth: timing failed" >&2; exit 1; }; \
	echo "Run time $$(( $$(date +%s) - start )) s" >> $(SYNTH_DIR)/report.txt; \
	cat $(SYNTH_DIR)/report.txt; \
	$(call check_report,$(SYNTH_DIR)/report.txt); \
	echo "synth: report in $(SYNTH_DIR)/report.txt, worst paths in $(SYNTH_DIR)/report_paths.rpt"

# Synthesize and time every unit alone, then list cells and slack by unit
synth-units: $(FILELIST) flow-home
	@mkdir -p $(UNITS_DIR); failed=""; summary=$(UNITS_DIR)/summary.txt; \
	printf "%-15s %8s %7s %10s %10s %10s %7s\n" Unit Cells Macros "WC setup" "WC regs" \
	  "BC hold" "Time/s" > $$summary; \
	for unit in $(SYNTH_UNITS); do \
	  log=$(UNITS_DIR)/$$unit.log; report=$(UNITS_DIR)/$$unit.txt; start=$$(date +%s); \
	  rm -rf $(UNITS_DIR)/*/asap7/$$unit $$report; \
	  echo "synth-units: $$unit through synthesis and timing, log in $$log"; \
	  if $(ORFS) WORK_HOME=$(abspath $(UNITS_DIR)) DESIGN_NAME=$$unit synth > $$log 2>&1 && \
	    $(ORFS) WORK_HOME=$(abspath $(UNITS_DIR)) DESIGN_NAME=$$unit $(ORFS_TIMING) \
	      TIMING_STAGE=synth TIMING_REPORT=$(abspath $$report) >> $$log 2>&1 && \
	    ( $(call check_report,$$report) ); then \
	    awk -v unit=$$unit -v time=$$(( $$(date +%s) - start )) \
	      '/^Corner/ { corner = $$2 } \
	       /worst setup slack/ && corner == "WC" { setup = $$4 } \
	       /worst internal slack/ && corner == "WC" { internal = $$4 } \
	       /worst hold slack/ && corner == "BC" { hold = $$4 } \
	       /^Standard cells/ { cells = $$3; macros = $$8 } \
	       END { printf "%-15s %8d %7d %10.1f %10.1f %10.1f %7d\n", unit, cells, macros, setup, \
	         internal, hold, time }' $$report >> $$summary; \
	    echo "synth-units: $$unit done"; \
	  else \
	    failed="$$failed $$unit"; echo "synth-units: $$unit FAILED"; tail -n 5 $$log; \
	  fi; \
	done; \
	cat $$summary; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed" >&2; exit 1; fi; \
	echo "synth-units: summary in $$summary, reports in $(UNITS_DIR)/<unit>.txt"

# Hierarchical layout
# Every unit of PNR_UNITS is hardened alone from syn/<unit>/config.mk and its own SDC, then the
# top is laid out with those units as blocks and every other unit flat. The flow's block rule
# names a <unit>_typ.lib that the abstract does not write when corners are defined, so it is
# linked to the unit's WC model once the unit is done.
# Trial blocks
# PNR_BLOCK_STAGE=floorplan or place stops every unit at that stage and makes its abstract from
# there, so that the top can be tried before the units are routed. The flow places the pins of a
# unit only after a global placement without them, so a floorplan block is taken from that step
# (3_2_place_iop), which has its macros, power grid and pins but no placed cells. Trial blocks
# have no GDS, so the top then stops after routing and its final report, before the GDS merge.
# They get their own folder so that they never mix with routed blocks. The setup repair of the
# floorplan step is skipped for them (the flow removes the synthesis buffers instead), because it
# ran for more than ten minutes on the port paths of ol_hist that fail their budgets, and a trial
# block is not expected to meet timing.
PNR_BLOCK_STAGE ?=
PNR_BLOCK_STEM = $(PNR_BLOCK_STEM_$(PNR_BLOCK_STAGE))
PNR_BLOCK_STEM_floorplan = 3_2_place_iop
PNR_BLOCK_STEM_place = 3_place
PNR_DIR := $(BUILD_DIR)/$(if $(PNR_BLOCK_STAGE),pnr-trial,pnr)
PNR_UNITS ?= ol_ctl ol_pred ol_ubtb ol_btb ol_tage ol_sc_loop ol_ittage ol_ras ol_hist ol_ftq \
  ol_predec ol_ibuf ol_lpbuf ol_update
unit_flow = TERM=$(FLOW_TERM) TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  RTL_FILELIST=$(abspath $(FILELIST)) NUM_CORES=$(JOBS) WORK_HOME=$(abspath $(1))
PNR_FLOW = $(call unit_flow,$(PNR_DIR))
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(1)/base

.PHONY: pnr pnr-top pnr-table pnr-stage

pnr-stage:
	@test -z "$(PNR_BLOCK_STAGE)" -o -n "$(PNR_BLOCK_STEM)" || \
	  { echo "error: PNR_BLOCK_STAGE must be floorplan, place or empty, not $(PNR_BLOCK_STAGE)" >&2; exit 1; }

# Harden one unit and time its routed layout, or stop it at the trial stage and make its abstract
# The unit's netlist is first timed against its SDC, so that an SDC that misses a port of the
# netlist or names one it lacks stops the run before placement.
pnr-unit-%: $(FILELIST) flow-home pnr-stage
	@mkdir -p $(PNR_DIR); unit=$*; log=$(PNR_DIR)/$$unit.log; report=$(PNR_DIR)/$$unit.txt; \
	test -f syn/$$unit/config.mk || { echo "error: syn/$$unit/config.mk is missing" >&2; exit 1; }; \
	rm -f $$report $(PNR_DIR)/$$unit.stage $(PNR_DIR)/$$unit.result $(PNR_DIR)/$${unit}_synth.txt \
	  $(call PNR_RESULTS,ol_bpu_$$unit)/$${unit}_typ.lib; \
	start=$$(date +%s); \
	echo "pnr: synthesizing $$unit and checking syn/$$unit/constraint.sdc against its netlist, log in $$log"; \
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk synth > $$log 2>&1 && \
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk $(subst BUDGET_,TIMING_,$(BUDGET_INSERTION)) \
	  $(ORFS_TIMING) TIMING_STAGE=synth TIMING_REPORT=$(abspath $(PNR_DIR))/$${unit}_synth.txt >> $$log 2>&1 || \
	  { sed -n '/^Constraints of/,/^$$/p' $(PNR_DIR)/$${unit}_synth.txt 2>/dev/null; tail -n 5 $$log; \
	    echo "pnr: $$unit FAILED before placement" >&2; exit 1; }; \
	if [ -n "$(PNR_BLOCK_STAGE)" ]; then \
	  echo "pnr: $$unit from syn/$$unit/config.mk to its $(PNR_BLOCK_STAGE) ($(PNR_BLOCK_STEM)), revision $$(git describe --always --dirty), log in $$log"; \
	  git describe --always --dirty > $(PNR_DIR)/$$unit.revision; \
	  $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk REMOVE_ABC_BUFFERS=1 $(PNR_BLOCK_STEM) > $$log 2>&1 && \
	  echo "pnr: abstract of $$unit from $(PNR_BLOCK_STEM)" && \
	  $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk do-generate_abstract \
	    ABSTRACT_SOURCE=$(PNR_BLOCK_STEM) >> $$log 2>&1 || \
	    { tail -n 5 $$log; echo "pnr: $$unit FAILED" >&2; exit 1; }; \
	  ln -sf $${unit}_WC.lib $(call PNR_RESULTS,ol_bpu_$$unit)/$${unit}_typ.lib; \
	  echo "$(PNR_BLOCK_STAGE)" > $(PNR_DIR)/$$unit.stage; echo "$(PNR_BLOCK_STAGE)" > $(PNR_DIR)/$$unit.result; \
	  echo "pnr: $$unit abstract written in $$(( $$(date +%s) - start )) s, not timed"; \
	  exit 0; \
	fi; \
	echo "pnr: $$unit from syn/$$unit/config.mk to a routed block, revision $$(git describe --always --dirty), log in $$log"; \
	git describe --always --dirty > $(PNR_DIR)/$$unit.revision; \
	if $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk generate_abstract > $$log 2>&1; then \
	  ln -sf $${unit}_WC.lib $(call PNR_RESULTS,ol_bpu_$$unit)/$${unit}_typ.lib; \
	  status=0; else status=1; fi; \
	echo "pnr: timing $$unit at the WC and BC corners"; \
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk $(ORFS_TIMING) TIMING_STAGE=final \
	  TIMING_REPORT=$(abspath $$report) >> $$log 2>&1 || status=1; \
	echo "Run time $$(( $$(date +%s) - start )) s" >> $$report; \
	cat $$report; \
	if [ $$status -ne 0 ]; then tail -n 5 $$log; echo FAILED > $(PNR_DIR)/$$unit.result; \
	  echo "pnr: $$unit FAILED" >&2; exit 1; fi; \
	echo passed > $(PNR_DIR)/$$unit.result; \
	echo "pnr: $$unit passed"

# Hierarchical netlist locations
HIER_DIR := $(BUILD_DIR)/hier
HIER_NETLIST_DIR := $(HIER_DIR)/netlist
HIER_FLOW = $(call unit_flow,$(HIER_DIR))
hier_results = $(HIER_DIR)/results/asap7/$(1)/base
SYN_SOURCES := $(shell grep -v -E '^\s*(//|#|$$)' $(FILELIST)) $(wildcard syn/asap7/*.sv)
BLOCK_NETLISTS = $(foreach block,$(PNR_UNITS),$(call hier_results,ol_bpu_$(block))/1_2_yosys.v)
TOP_NETLIST = $(call hier_results,ol_bpu)/1_2_yosys.v
BUDGET_DIR := $(HIER_DIR)/budget
BUDGET_CORNERS := WC BC
BUDGET_INSERTION := BUDGET_INSERTION_WC=200 BUDGET_INSERTION_BC=100
flow_libs = $$($(HIER_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk print-$(1)_LIB_FILES | \
  sed -n "s/^$(1)_LIB_FILES: //p")

# Time a block's netlist against its SDC, before placement
# The netlist is the one that make budgets timed. Each corner gives every register and macro clock
# pin the insertion delay that the budgets assumed, so that port paths are timed as after clock
# tree synthesis. It has its own WORK_HOME, so that it can run beside a layout of the same block.
PNR_SYNTH_DIR := $(BUILD_DIR)/pnr_synth
PNR_SYNTH_FLOW = $(call unit_flow,$(PNR_SYNTH_DIR))

pnr-synth-%: $(call hier_results,ol_bpu_%)/1_2_yosys.v flow-home
	@mkdir -p $(PNR_SYNTH_DIR); unit=$*; log=$(PNR_SYNTH_DIR)/$$unit.log; report=$(PNR_SYNTH_DIR)/$$unit.txt; \
	results=$(PNR_SYNTH_DIR)/results/asap7/ol_bpu_$$unit/base; \
	rm -rf $$results $$report; mkdir -p $$results; \
	cp $(call hier_results,ol_bpu_$$unit)/1_synth.odb $$results/; cp syn/$$unit/constraint.sdc $$results/1_synth.sdc; \
	echo "pnr-synth: timing the netlist of $$unit in $(HIER_DIR) against syn/$$unit/constraint.sdc, log in $$log"; \
	$(PNR_SYNTH_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk $(subst BUDGET_,TIMING_,$(BUDGET_INSERTION)) \
	  $(ORFS_TIMING) TIMING_STAGE=synth TIMING_REPORT=$(abspath $$report) > $$log 2>&1 || \
	  { cat $$report 2>/dev/null; tail -n 20 $$log >&2; echo "pnr-synth: $$unit timing failed" >&2; exit 1; }; \
	cat $$report; \
	$(call check_report,$$report); \
	echo "pnr-synth: report in $$report, worst paths in $(PNR_SYNTH_DIR)/$${unit}_paths.rpt"

# Lay out the top with the hardened units as blocks
# A trial top stops before the GDS merge, which needs the GDS of every block, so it runs through
# routing and the final report (extraction) only. Every block must come from the same stage.
PNR_TOP_GOALS = $(if $(PNR_BLOCK_STAGE),route $(abspath $(PNR_DIR))/logs/asap7/ol_bpu/base/6_report.log \
  $(abspath $(call PNR_RESULTS,ol_bpu))/6_final.sdc)

pnr-top: $(FILELIST) flow-home pnr-stage
	@mkdir -p $(PNR_DIR); log=$(PNR_DIR)/ol_bpu.log; report=$(PNR_DIR)/ol_bpu.txt; \
	for unit in $(PNR_UNITS); do \
	  test -f $(call PNR_RESULTS,ol_bpu_$$unit)/$${unit}_typ.lib || \
	    { echo "error: $$unit is not hardened, run make pnr-unit-$$unit" >&2; exit 1; }; \
	  stage=$$(cat $(PNR_DIR)/$$unit.stage 2>/dev/null || true); \
	  test "$$stage" = "$(PNR_BLOCK_STAGE)" || \
	    { echo "error: $$unit in $(PNR_DIR) is a $${stage:-routed} block, not $(or $(PNR_BLOCK_STAGE),routed)" >&2; exit 1; }; \
	done; \
	rm -f $$report; start=$$(date +%s); \
	echo "pnr: ol_bpu with $(or $(PNR_BLOCK_STAGE),routed) blocks $(PNR_UNITS), revision $$(git describe --always --dirty), log in $$log"; \
	git describe --always --dirty > $(PNR_DIR)/ol_bpu.revision; \
	status=0; \
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk HARDENED_UNITS="$(PNR_UNITS)" $(PNR_TOP_GOALS) > $$log 2>&1 || status=1; \
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk HARDENED_UNITS="$(PNR_UNITS)" $(ORFS_TIMING) \
	  TIMING_STAGE=final TIMING_REPORT=$(abspath $$report) >> $$log 2>&1 || status=1; \
	if [ -n "$(PNR_BLOCK_STAGE)" ]; then \
	  echo "Trial with $(PNR_BLOCK_STAGE) blocks, stopped before the GDS merge" >> $$report; fi; \
	echo "Run time $$(( $$(date +%s) - start )) s" >> $$report; \
	cat $$report; \
	if [ $$status -ne 0 ]; then tail -n 5 $$log; echo "pnr: ol_bpu FAILED" >&2; exit 1; fi; \
	echo "pnr: ol_bpu passed"

# Harden every unit, keep going past a failure, then lay out the top
# The units, largest first, are cut into PNR_PARALLEL queues of neighbouring sizes, and the queues
# run side by side, each unit on its share of JOBS. A block of 45,000 cells took 12.8 GB in
# detailed routing, so two of the largest together would not fit in 24 GB, while the first queue
# beside the second stays within it. The top is laid out whenever every unit left an abstract, even
# one whose own timing failed, so that one run lays out every block and the top, and the target
# fails at the end if any layout failed.
PNR_PARALLEL ?= 2
PNR_UNIT_JOBS = $(shell echo $$(( $(JOBS) / $(PNR_PARALLEL) > 0 ? $(JOBS) / $(PNR_PARALLEL) : 1 )))
PNR_ORDER := ol_btb ol_update ol_ibuf ol_ras ol_sc_loop ol_ftq ol_predec ol_lpbuf ol_hist ol_pred \
  ol_ubtb ol_ctl ol_tage ol_ittage
PNR_SCHEDULE = $(filter $(PNR_UNITS),$(PNR_ORDER)) $(filter-out $(PNR_ORDER),$(PNR_UNITS))
PNR_QUEUE_LENGTH = $(shell echo $$(( ($(words $(PNR_SCHEDULE)) + $(PNR_PARALLEL) - 1) / $(PNR_PARALLEL) )))
pnr_queue = $(wordlist $(shell echo $$(( ($(1) - 1) * $(PNR_QUEUE_LENGTH) + 1 ))),\
  $(shell echo $$(( $(1) * $(PNR_QUEUE_LENGTH) ))),$(PNR_SCHEDULE))
PNR_QUEUES = $(shell seq $(PNR_PARALLEL))

.PHONY: $(addprefix pnr-queue-,$(PNR_QUEUES))
$(addprefix pnr-queue-,$(PNR_QUEUES)): pnr-queue-%:
	@for unit in $(call pnr_queue,$*); do $(MAKE) --no-print-directory pnr-unit-$$unit || true; done

pnr: $(FILELIST) flow-home
	@$(DRY_RUN) start=$$(date +%s); failed=""; missing=""; \
	echo "pnr: hardening $(words $(PNR_UNITS)) units in $(PNR_PARALLEL) queues side by side on $(PNR_UNIT_JOBS) cores each"; \
	$(foreach queue,$(PNR_QUEUES),echo "pnr: queue $(queue): $(call pnr_queue,$(queue))";) \
	$(MAKE) --no-print-directory -j$(PNR_PARALLEL) --output-sync=line JOBS=$(PNR_UNIT_JOBS) \
	  $(addprefix pnr-queue-,$(PNR_QUEUES)) || true; \
	for unit in $(PNR_UNITS); do \
	  grep -qx $(or $(PNR_BLOCK_STAGE),passed) $(PNR_DIR)/$$unit.result 2>/dev/null || failed="$$failed $$unit"; \
	  test -f $(call PNR_RESULTS,ol_bpu_$$unit)/$${unit}_typ.lib || missing="$$missing $$unit"; \
	done; \
	if [ -z "$$missing" ]; then \
	  $(MAKE) --no-print-directory pnr-top || failed="$$failed ol_bpu"; \
	else \
	  echo "pnr: top not laid out, no abstract of$$missing" >&2; failed="$$failed ol_bpu"; \
	fi; \
	tabled=""; \
	for design in $(PNR_UNITS) ol_bpu; do test -f $(PNR_DIR)/$$design.txt && tabled="$$tabled $$design"; done; \
	test -z "$$tabled" || $(MAKE) --no-print-directory pnr-table PNR_TABLE="$$tabled" || failed="$$failed table"; \
	echo "pnr: run time $$(( $$(date +%s) - start )) s"; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed" >&2; exit 1; fi; \
	echo "pnr: every block and the top passed"

# Hierarchical netlist and block budgets
# Each block of PNR_UNITS is synthesized by its own flow run from syn/<block>/config.mk, and the top
# by syn/config.mk with the blocks as black boxes, bound to port-only Liberty views of the block
# netlists. Copies of the netlists are left in $(HIER_NETLIST_DIR) for simulation. make budgets then
# times the blocks' netlists under the top netlist at WC and BC and writes every block's SDC.
.PHONY: budgets hier-netlist

# Synthesize one block as its layout does
# Synthesis reads only the clock period from the SDC, so the block is synthesized against the top's
# SDC. A block then needs no SDC of its own before its first budgets, and a new SDC does not start
# a new synthesis. Its layout, run against its own SDC of the same period, gets the same netlist.
$(call hier_results,ol_bpu_%)/1_2_yosys.v: $(SYN_SOURCES) syn/%/config.mk syn/unit.mk syn/flow.mk | flow-home
	@mkdir -p $(HIER_DIR); log=$(HIER_DIR)/$*.log; start=$$(date +%s); \
	rm -rf $(HIER_DIR)/{results,logs,objects,reports}/asap7/ol_bpu_$*; \
	echo "hier: synthesizing $* from syn/$*/config.mk, log in $$log"; \
	/usr/bin/time -f "hier: $* peak %M KB" -a -o $$log env $(HIER_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk \
	  SDC_FILE=$(CURDIR)/syn/constraint.sdc synth > $$log 2>&1 || { tail -n 20 $$log >&2; echo "hier: $* synthesis failed" >&2; exit 1; }; \
	echo "hier: $* synthesized in $$(( $$(date +%s) - start )) s, $$(tail -n 1 $$log | sed 's/^hier: //')"

# Synthesize the top with every block as a black box
# The flow's block rule builds a block's abstract whenever its LEF is missing, so a placeholder LEF
# stands beside each Liberty view. Only Yosys runs here, which reads no LEF.
$(TOP_NETLIST): $(BLOCK_NETLISTS) $(SYN_SOURCES) syn/config.mk syn/flow.mk syn/block_lib.py
	@for block in $(PNR_UNITS); do \
	  results=$(call hier_results,ol_bpu_$$block); \
	  syn/block_lib.py $$results/1_2_yosys.v $$block $$results/$${block}_typ.lib; \
	  ln -sf $${block}_typ.lib $$results/$${block}_WC.lib; ln -sf $${block}_typ.lib $$results/$${block}_BC.lib; \
	  echo "# placeholder, synthesis reads no LEF" > $$results/$$block.lef; \
	done; \
	log=$(HIER_DIR)/ol_bpu.log; start=$$(date +%s); \
	rm -rf $(HIER_DIR)/{results,logs,objects,reports}/asap7/ol_bpu; \
	echo "hier: synthesizing ol_bpu with blocks $(PNR_UNITS), log in $$log"; \
	$(HIER_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk HARDENED_UNITS="$(PNR_UNITS)" $(abspath $@) > $$log 2>&1 || \
	  { tail -n 20 $$log >&2; echo "hier: ol_bpu synthesis failed" >&2; exit 1; }; \
	mkdir -p $(HIER_NETLIST_DIR); rm -f $(HIER_NETLIST_DIR)/*.v; cp $@ $(HIER_NETLIST_DIR)/ol_bpu.v; \
	for block in $(PNR_UNITS); do cp $(call hier_results,ol_bpu_$$block)/1_2_yosys.v $(HIER_NETLIST_DIR)/$$block.v; done; \
	echo "hier: ol_bpu synthesized in $$(( $$(date +%s) - start )) s, netlists in $(HIER_NETLIST_DIR)"

hier-netlist: $(TOP_NETLIST)

# Time the hierarchical design at both corners and write the block SDCs
budgets: $(TOP_NETLIST)
	@mkdir -p $(BUDGET_DIR); rm -f $(BUDGET_DIR)/*.txt; \
	export $(BUDGET_INSERTION) BUDGET_DIR=$(abspath $(BUDGET_DIR)) BUDGET_BLOCKS="$(PNR_UNITS)" BUDGET_SYN=$(CURDIR)/syn \
	  BUDGET_TOP=$(abspath $(TOP_NETLIST)) \
	  BUDGET_NETLISTS="$(abspath $(BLOCK_NETLISTS))"; \
	for corner in $(BUDGET_CORNERS); do \
	  echo "budgets: timing the hierarchical design at $$corner, log in $(BUDGET_DIR)/$$corner.log"; \
	  BUDGET_STEP=$$corner BUDGET_LIBS="$(call flow_libs,$${corner})" /usr/bin/time -f "budgets: $$corner peak %M KB, %e s" \
	    sta -no_init -exit syn/budget.tcl > $(BUDGET_DIR)/$$corner.log 2>&1 & \
	done; \
	wait; failed=0; \
	for corner in $(BUDGET_CORNERS); do \
	  grep "^budget" $(BUDGET_DIR)/$$corner.log || true; \
	  grep -q "port bits timed at $$corner" $(BUDGET_DIR)/$$corner.log && \
	    ! grep -q "could not be timed\|^Error" $(BUDGET_DIR)/$$corner.log || \
	    { tail -n 20 $(BUDGET_DIR)/$$corner.log >&2; failed=1; }; \
	done; \
	test $$failed -eq 0 || { echo "budgets: timing failed" >&2; exit 1; }; \
	BUDGET_STEP=sdc sta -no_init -exit syn/budget.tcl > $(BUDGET_DIR)/sdc.log 2>&1; \
	cat $(BUDGET_DIR)/sdc.log | grep "^budget"; \
	test $$(grep -c "^budget: wrote" $(BUDGET_DIR)/sdc.log) -eq $(words $(PNR_UNITS)) || \
	  { tail -n 20 $(BUDGET_DIR)/sdc.log >&2; echo "budgets: writing the SDCs failed" >&2; exit 1; }; \
	echo "budgets: wrote syn/<block>/constraint.sdc for $(PNR_UNITS)"; \
	echo "budgets: short paths in $(BUDGET_DIR)/short_paths.txt, worst slack by block in $(BUDGET_DIR)/WC_worst.txt"

# Time the paths from named registers and macros on the netlist of make synth
# PATHS_FROM holds Tcl regular expressions of instance names, for example
# PATHS_FROM='^u_sc_loop[.]u_sc[.]thr_o'. PATHS_SYNTH names the WORK_HOME of another make synth run.
PATHS_DIR := $(BUILD_DIR)/paths
PATHS_SYNTH ?= $(SYNTH_DIR)/flow
PATHS_SOURCE = $(PATHS_SYNTH)/results/asap7/$(TOP)/base
PATHS_RESULTS = $(PATHS_DIR)/results/asap7/$(TOP)/base

.PHONY: synth-paths
synth-paths: flow-home
	@test -n "$(PATHS_FROM)" || { echo "error: PATHS_FROM must name registers or macros" >&2; exit 1; }; \
	for file in 1_synth.odb 1_synth.sdc; do \
	  test -f $(PATHS_SOURCE)/$$file || { echo "error: $(PATHS_SOURCE)/$$file is missing, run make synth" >&2; exit 1; }; \
	done; \
	mkdir -p $(PATHS_RESULTS); \
	cp $(PATHS_SOURCE)/1_synth.odb $(PATHS_SOURCE)/1_synth.sdc $(PATHS_RESULTS)/; \
	echo "synth-paths: timing the paths from $(PATHS_FROM), log in $(PATHS_DIR)/paths.log"; \
	$(ORFS) WORK_HOME=$(abspath $(PATHS_DIR)) DESIGN_NAME=$(TOP) run RUN_SCRIPT=$(CURDIR)/syn/paths.tcl \
	  RUN_LOG_NAME_STEM=paths PATHS_FROM='$(PATHS_FROM)' PATHS_REPORT=$(abspath $(PATHS_DIR))/report.txt \
	  > $(PATHS_DIR)/paths.log 2>&1 || \
	  { tail -n 20 $(PATHS_DIR)/paths.log >&2; echo "synth-paths: timing failed" >&2; exit 1; }; \
	cat $(PATHS_DIR)/report.txt

# Tabulate the flow reports of every layout
PNR_TABLE ?= $(PNR_UNITS) ol_bpu

pnr-table:
	scripts/pnr_table.py $(PNR_DIR) $(PNR_TABLE)

# Line, branch and cover-point coverage
include dv/coverage/coverage.mk

# SymbiYosys proofs
include dv/formal/formal.mk

# Gate-level check
include dv/gate/gate.mk
