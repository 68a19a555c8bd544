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

.PHONY: coverage

# Run every test target instrumented, keep going past a failure, then merge and report
coverage: $(FILELIST)
	@start=$$(date +%s); failed=""; sources=$$(cat $$(cat $(FILELIST)) | cksum); \
	rm -rf $(COVERAGE_DATA) $(COVERAGE_DIR)/annotated; mkdir -p $(COVERAGE_DATA); \
	{ cat $(FILELIST); echo dv/coverage/ol_cover.sv; } > $(COVERAGE_FILELIST); \
	for target in $(COVERAGE_TESTS); do \
	  out=$(COVERAGE_DATA)/$$target; log=$(COVERAGE_DIR)/$$target.log; mkdir -p $$out; \
	  echo "coverage: running $$target instrumented, log in $$log"; \
	  if $(MAKE) --no-print-directory COVERAGE=1 BUILD_DIR=$(COVERAGE_BUILD) \
	      FILELIST=$(COVERAGE_FILELIST) COVERAGE_OUT=$$out $$target > $$log 2>&1; then \
	    echo "coverage: $$target passed"; \
	  else \
	    failed="$$failed $$target"; echo "coverage: $$target FAILED"; tail -n 5 $$log; \
	  fi; \
	  runs=$$(grep -cE '^(PASS|FAIL) ' $$log || true); runs=$$(( runs > 0 ? runs : 1 )); \
	  files=$$(find $$out -name '*.dat' | wc -l); \
	  echo "coverage: $$target gave $$files data files for $$runs runs"; \
	  if [ $$files -lt $$runs ]; then failed="$$failed $$target-data"; \
	    echo "coverage: $$target is missing coverage data" >&2; fi; \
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
	if [ -n "$$failed" ]; then echo "coverage: FAILED:$$failed" >&2; exit 1; fi; \
	echo "coverage: passed"
