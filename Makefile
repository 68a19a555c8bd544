# Olifants-BPU build

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

TOP ?= ol_bpu
FILELIST ?= rtl/ol_bpu.f
WAIVERS := rtl/lint/waivers.vlt
BUILD_DIR ?= build
JOBS ?= 2

# Lint settings
# A slang warning is waived by a -Wno-<name> entry here, each with its reason on the line above.
SLANG_FLAGS := -Wextra -Werror

# Simulation settings shared by every test
# A test that needs delays or events in SystemVerilog adds --timing to its own flags.
VERILATOR ?= verilator
SIM_SEED ?= 1
VERILATOR_SIM_FLAGS := --assert --x-assign unique --x-initial unique -O2 --threads 1 \
  --build -j $(JOBS) -CFLAGS -O2 $(WAIVERS)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

# Verilate one test: $(call verilate,<build folder>,<top module>,<sources and flags>)
verilate = mkdir -p $(1) && $(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(1) --top-module $(2) $(3)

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
	@echo "  test     every unit and top-level test: $(or $(TEST_TARGETS),none defined yet)"
	@echo "  mutants  apply each mutant of dv/mutants/mutants.tsv to a copy and run its test"
	@echo "  clean    remove $(BUILD_DIR)/"

$(FILELIST):
	@echo "error: file list $(FILELIST) is missing" >&2
	@exit 1

lint: $(FILELIST)
	@echo "lint: verilator -Wall on $(FILELIST), top $(TOP)"
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(FILELIST) --top-module $(TOP)
	@echo "lint: slang on $(FILELIST), top $(TOP)"
	slang $(SLANG_FLAGS) -f $(FILELIST) --top $(TOP)
	@echo "lint: passed"

elab: $(FILELIST)
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp ELAB_TOP=$(TOP) ELAB_FILELIST=$(FILELIST) ELAB_DIR=$(BUILD_DIR)/elab \
	  yosys -q -l $(BUILD_DIR)/elab/yosys.log -c syn/elab.tcl

# Run every test target, keep going past a failure and fail when none is defined
test:
	@targets="$(strip $(TEST_TARGETS))"; \
	if [ -z "$$targets" ]; then echo "test: no test target is defined" >&2; exit 1; fi; \
	passed=0; failed=0; \
	for target in $$targets; do \
	  echo "test: running $$target"; \
	  if $(MAKE) --no-print-directory $$target; then \
	    passed=$$((passed + 1)); echo "test: $$target passed"; \
	  else \
	    failed=$$((failed + 1)); echo "test: $$target FAILED"; \
	  fi; \
	done; \
	echo "test: $$passed of $$((passed + failed)) test targets passed"; \
	[ $$failed -eq 0 ]

mutants:
	scripts/mutants.sh run

clean:
	rm -rf $(BUILD_DIR)

# Line, branch and cover-point coverage
include dv/coverage/coverage.mk
