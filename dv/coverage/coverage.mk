# Line, branch and cover-point coverage

COVERAGE_DIR ?= $(BUILD_DIR)/coverage
COVERAGE_GOAL ?= 90
COVERAGE_FILELIST := $(COVERAGE_DIR)/ol_bpu_cover.f
COVERAGE_BUILD := $(COVERAGE_DIR)/build
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_EXCLUSIONS := dv/coverage/exclusions

# The model self-test and the harness self-test on its behavioural front end simulate no RTL
COVERAGE_TESTS := $(filter-out test-model test-top-selftest,$(TEST_TARGETS))

# Instrument every build of a test run under the coverage target
# COVERAGE_OUT is the data folder of one test target. A unit testbench writes its data when it
# finishes, and the harness writes one file per run from the final block of ol_cover_bpu.
# A target may run several testbenches, so each file is named by the process ID of its run.
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user

# Line counters keep Verilator from splitting some struct and array signals, which it then reports
# as circular logic (UNOPTFLAT). The warning is about simulation speed, and `make lint` checks the
# design without counters, so it is waived here only.
VERILATOR_SIM_FLAGS += -Wno-UNOPTFLAT
SIM_RUN_FLAGS += +verilator+coverage+file+$(COVERAGE_OUT)/unit-$$$$.dat
export OL_COVERAGE_DIR := $(abspath $(COVERAGE_OUT))
$(HARNESS_BIN): dv/coverage/ol_cover_write.cpp
$(HARNESS_BIN): VERILATOR_SIM_FLAGS += $(abspath dv/coverage/ol_cover_write.cpp)

# The boundary testbench builds the whole file list, and so ol_cover_bpu, into a binary of its own
test-unit-boundary: VERILATOR_SIM_FLAGS += $(abspath dv/coverage/ol_cover_write.cpp)
endif

# Test targets in instrumented groups: the harness targets share one build of the harness, and
# every unit testbench is a group of its own
COVERAGE_HARNESS_TESTS := $(filter-out test-unit-%,$(COVERAGE_TESTS))
COVERAGE_GROUPS := $(if $(COVERAGE_HARNESS_TESTS),harness) $(filter test-unit-%,$(COVERAGE_TESTS))
COVERAGE_RUNS := $(addprefix coverage-run-,$(COVERAGE_GROUPS))

# Run one make on the instrumented build. The programs and their recorded paths do not depend on
# the RTL, so the instrumented runs read those of the plain build in $(PROG_BUILD).
coverage_make = $(MAKE) --no-print-directory COVERAGE=1 BUILD_DIR=$(COVERAGE_BUILD) \
  FILELIST=$(COVERAGE_FILELIST) PROG_BUILD=$(abspath $(PROG_BUILD)) COVERAGE_OUT=$(1)

# SymbiYosys tasks behind the cover points that dv/coverage/exclusions declares unreachable
COVERAGE_SBY := dv/coverage/ubtb_s3_inval.sby
COVERAGE_SBY_TASKS := prove reach

.PHONY: coverage coverage-proofs $(COVERAGE_RUNS)

# Run every task, each of which must pass
coverage-proofs:
	@status=0; \
	for task in $(COVERAGE_SBY_TASKS); do \
	  name=$(basename $(notdir $(COVERAGE_SBY)))-$$task; log=$(COVERAGE_DIR)/$$name.log; start=$$(date +%s); \
	  echo "coverage: SymbiYosys task $$name, log in $$log"; \
	  ( cd $(dir $(COVERAGE_SBY)) && TMPDIR=/tmp sby -f -d $(abspath $(COVERAGE_DIR))/$$name \
	    $(notdir $(COVERAGE_SBY)) $$task ) > $$log 2>&1 || true; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -n 1); \
	  echo "coverage: $$name $${result:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  if [ "$$result" != PASS ]; then status=1; echo "coverage: $$name FAILED"; tail -n 5 $$log; fi; \
	done; \
	exit $$status

# Run one group instrumented and check that each testbench run left its data file
$(COVERAGE_RUNS): coverage-run-%:
	@targets="$(if $(filter harness,$*),$(COVERAGE_HARNESS_TESTS),$*)"; \
	out=$(COVERAGE_DATA)/$*; log=$(COVERAGE_DIR)/$*.log; start=$$(date +%s); status=0; \
	mkdir -p $$out; \
	echo "coverage: running $$targets instrumented, log in $$log"; \
	if ! $(call coverage_make,$$out) -k $$targets > $$log 2>&1; then \
	  status=1; echo "coverage: $* FAILED"; tail -n 5 $$log; \
	fi; \
	runs=$$(grep -cE '^(PASS|FAIL) ' $$log || true); runs=$$(( runs > 0 ? runs : 1 )); \
	files=$$(find $$out -name '*.dat' | wc -l); \
	echo "coverage: $* gave $$files data files for $$runs runs in $$(( $$(date +%s) - start )) s"; \
	if [ $$files -lt $$runs ]; then status=1; echo "coverage: $* FAILED, it is missing coverage data"; fi; \
	exit $$status

# Run every group side by side under one job budget, keep going past a failure, then merge and
# report. The harness group starts first, as its build and runs take longest.
coverage: $(FILELIST)
	@start=$$(date +%s); failed=""; sources=$$(cat $$(cat $(FILELIST)) | cksum); \
	rm -rf $(COVERAGE_DATA) $(COVERAGE_DIR)/annotated; mkdir -p $(COVERAGE_DATA); \
	{ cat $(FILELIST); echo dv/coverage/ol_cover.sv; } > $(COVERAGE_FILELIST); \
	echo "coverage: running $(words $(COVERAGE_GROUPS)) groups and the SymbiYosys tasks, $(JOBS) jobs at a time"; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(COVERAGE_RUNS) coverage-proofs \
	  2>&1 | tee $(COVERAGE_DIR)/runs.log || true; \
	failed=$$(sed -nE 's/^coverage: (\S+) FAILED.*/\1/p' $(COVERAGE_DIR)/runs.log | sort -u | xargs); \
	for group in $(COVERAGE_GROUPS); do \
	  grep -q "^coverage: $$group gave " $(COVERAGE_DIR)/runs.log || failed="$$failed $$group"; \
	done; \
	for task in $(COVERAGE_SBY_TASKS); do \
	  grep -q "^coverage: $(basename $(notdir $(COVERAGE_SBY)))-$$task PASS " $(COVERAGE_DIR)/runs.log || \
	    failed="$$failed $(basename $(notdir $(COVERAGE_SBY)))-$$task"; \
	done; \
	if [ "$$(cat $$(cat $(FILELIST)) | cksum)" != "$$sources" ]; then failed="$$failed sources"; \
	  echo "coverage: the RTL changed during the run, so the data mixes versions" >&2; fi; \
	echo "coverage: merging into $(COVERAGE_DIR)/merged.dat"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$(find $(COVERAGE_DATA) -name '*.dat' | sort); \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null; \
	python3 scripts/coverage_report.py --goal $(COVERAGE_GOAL) --filelist $(FILELIST) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  $(COVERAGE_DIR)/merged.dat | tee $(COVERAGE_DIR)/report.txt || failed="$$failed report"; \
	echo "coverage: run time $$(( $$(date +%s) - start )) s" | tee -a $(COVERAGE_DIR)/report.txt; \
	echo "coverage: annotated sources in $(COVERAGE_DIR)/annotated, uncovered points in $(COVERAGE_DIR)/uncovered.txt"; \
	if [ -n "$$failed" ]; then echo "coverage: FAILED: $$failed" >&2; exit 1; fi; \
	echo "coverage: passed"
