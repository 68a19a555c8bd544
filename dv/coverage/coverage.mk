# Line, branch and cover-point coverage

COVERAGE_DIR ?= $(BUILD_DIR)/coverage
COVERAGE_GOAL ?= 90
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_EXCLUSIONS := dv/coverage/exclusions
TEST_BUILD := $(BUILD_DIR)/test
COVERAGE_FILELIST := $(TEST_BUILD)/ol_bpu_cover.f

# Sources of a test run, summed to tell whether the coverage data is still that of the work tree
# The mutant table is left out, as make mutants writes its results there while the tests run.
TEST_SOURCES_SUM = find rtl dv include Makefile -path dv/mutants -prune -o -type f -print | LC_ALL=C sort | \
  xargs cat | cksum
TEST_STAMP := $(COVERAGE_DIR)/tests.done

# Instrument every build of a test run under make test
# COVERAGE_OUT is the data folder of one test group. A unit testbench writes its data when it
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

# Test groups: the harness targets share one build of the harness, and every unit testbench and
# the model self-test is a group of its own. The model self-test and the harness self-test on its
# behavioural front end simulate no RTL and leave no data.
TEST_HARNESS_TARGETS := $(filter-out test-unit-% test-model,$(TEST_TARGETS))
TEST_GROUPS := $(strip $(if $(TEST_HARNESS_TARGETS),harness) $(filter test-model test-unit-%,$(TEST_TARGETS)))
TEST_GROUP_RUNS := $(addprefix test-group-,$(TEST_GROUPS))
TEST_NO_DATA := test-model

# Run one make on the instrumented build. The programs and their recorded paths do not depend on
# the RTL, so the instrumented runs read those of the plain build in $(PROG_BUILD).
coverage_make = $(MAKE) --no-print-directory COVERAGE=1 BUILD_DIR=$(TEST_BUILD) \
  FILELIST=$(COVERAGE_FILELIST) PROG_BUILD=$(abspath $(PROG_BUILD)) COVERAGE_OUT=$(1)

# SymbiYosys tasks behind the cover points that dv/coverage/exclusions declares unreachable
COVERAGE_SBY := dv/coverage/ubtb_s3_inval.sby
COVERAGE_SBY_TASKS := prove reach
COVERAGE_SBY_NAME := $(basename $(notdir $(COVERAGE_SBY)))

.PHONY: coverage coverage-proofs $(TEST_GROUP_RUNS)

# Run every task, each of which must pass, and keep each result for the coverage target
coverage-proofs:
	@mkdir -p $(COVERAGE_DIR); status=0; \
	for task in $(COVERAGE_SBY_TASKS); do \
	  name=$(COVERAGE_SBY_NAME)-$$task; log=$(COVERAGE_DIR)/$$name.log; start=$$(date +%s); \
	  rm -f $(COVERAGE_DIR)/$$name.result; \
	  echo "coverage: SymbiYosys task $$name, log in $$log"; \
	  ( cd $(dir $(COVERAGE_SBY)) && TMPDIR=/tmp sby -f -d $(abspath $(COVERAGE_DIR))/$$name \
	    $(notdir $(COVERAGE_SBY)) $$task ) > $$log 2>&1 || true; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -n 1); \
	  echo "$${result:-ERROR}" > $(COVERAGE_DIR)/$$name.result; \
	  echo "coverage: $$name $${result:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  if [ "$$result" != PASS ]; then status=1; echo "coverage: $$name FAILED"; tail -n 5 $$log; fi; \
	done; \
	exit $$status

# Run one group instrumented and check that each testbench run left its data file
$(TEST_GROUP_RUNS): test-group-%:
	@targets="$(if $(filter harness,$*),$(TEST_HARNESS_TARGETS),$*)"; \
	out=$(COVERAGE_DATA)/$*; log=$(TEST_BUILD)/$*.log; start=$$(date +%s); status=0; \
	mkdir -p $$out; \
	echo "test: running $$targets, log in $$log"; \
	$(call coverage_make,$$out) -k $$targets 2>&1 | tee $$log || status=1; \
	runs=$$(grep -cE '^(PASS|FAIL) ' $$log || true); runs=$$(( runs > 0 ? runs : 1 )); \
	files=$$(find $$out -name '*.dat' | wc -l); \
	if [ -z "$(filter $*,$(TEST_NO_DATA))" ] && [ $$files -lt $$runs ]; then \
	  status=1; echo "test: $* left $$files coverage data files for $$runs runs"; \
	fi; \
	if [ $$status -ne 0 ]; then tail -n 5 $$log; fi; \
	echo "test: $* $$([ $$status -eq 0 ] && echo passed || echo FAILED) in $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Merge and report the data of the last make test, and run the proofs. A make test of the same
# sources runs first when the data is missing or older than the work tree, or is waited for when
# it is a goal of the same make.
coverage: $(FILELIST) | $(filter test,$(MAKECMDGOALS))
	@$(DRY_RUN) start=$$(date +%s); failed=""; rm -f $(COVERAGE_DIR)/*.result; \
	if [ "$$(cat $(TEST_STAMP) 2>/dev/null | cut -d' ' -f1-2)" != "$$($(TEST_SOURCES_SUM))" ]; then \
	  echo "coverage: no make test data of these sources, running make test and the proofs"; \
	  $(MAKE) --no-print-directory -k $(SUBMAKE_JOBS) test coverage-proofs || true; \
	else \
	  echo "coverage: reading the data of make test, running the proofs"; \
	  $(MAKE) --no-print-directory coverage-proofs || true; \
	fi; \
	for task in $(COVERAGE_SBY_TASKS); do \
	  [ "$$(cat $(COVERAGE_DIR)/$(COVERAGE_SBY_NAME)-$$task.result 2>/dev/null)" = PASS ] || \
	    failed="$$failed $(COVERAGE_SBY_NAME)-$$task"; \
	done; \
	verdict=$$(cut -d' ' -f3 $(TEST_STAMP) 2>/dev/null || true); \
	if [ "$$verdict" != passed ]; then failed="$$failed test"; \
	  echo "coverage: make test did not pass, so its data is incomplete" >&2; fi; \
	echo "coverage: merging into $(COVERAGE_DIR)/merged.dat"; \
	rm -rf $(COVERAGE_DIR)/annotated; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$(find $(COVERAGE_DATA) -name '*.dat' | sort); \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null; \
	python3 scripts/coverage_report.py --goal $(COVERAGE_GOAL) --filelist $(FILELIST) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  $(COVERAGE_DIR)/merged.dat | tee $(COVERAGE_DIR)/report.txt || failed="$$failed report"; \
	echo "coverage: run time $$(( $$(date +%s) - start )) s" | tee -a $(COVERAGE_DIR)/report.txt; \
	echo "coverage: annotated sources in $(COVERAGE_DIR)/annotated, uncovered points in $(COVERAGE_DIR)/uncovered.txt"; \
	if [ -n "$$failed" ]; then echo "coverage: FAILED: $$failed" >&2; exit 1; fi; \
	echo "coverage: passed"
