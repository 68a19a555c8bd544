# Top-level harness

-include dv/model/model.mk

HARNESS_BUILD := $(BUILD_DIR)/harness
HARNESS_OBJ := $(HARNESS_BUILD)/obj
HARNESS_BIN := $(HARNESS_OBJ)/Vtb_top
HARNESS_LOGS := $(HARNESS_BUILD)/logs
HARNESS_CPP := $(addprefix dv/tb/,tb_main.cpp tb_backend.cpp tb_fetch.cpp tb_program.cpp tb_rtl.cpp \
  tb_stub.cpp tb_model.cpp)
HARNESS_HDRS := $(wildcard dv/tb/*.h)
HARNESS_CHECKERS := dv/formal/ol_ftq_checker.sv dv/formal/ol_ftq_bind.sv \
  dv/formal/ol_ibuf_checker.sv dv/formal/ol_ibuf_bind.sv dv/formal/ol_loop_rules.sv \
  dv/formal/ol_loop_bind.sv
HARNESS_RTL := $(shell cat $(FILELIST) 2>/dev/null) $(HARNESS_CHECKERS) dv/tb/tb_top.sv
HARNESS_SEEDS ?= 1 2 3 4

# Link the reference model when its sources exist
HARNESS_MODEL_SRCS := $(wildcard $(MODEL_SRCS))
HARNESS_MODEL_FLAGS := $(if $(HARNESS_MODEL_SRCS),-CFLAGS -DOL_HAVE_MODEL $(abspath $(HARNESS_MODEL_SRCS)))

# Directed test program
$(eval $(call PROG_RULES,pagecross))
.SECONDARY: $(call PROG_OUTPUTS,pagecross pagecross_short)

# Every program's short variant on fixed seeds with random timing, faults and interrupts
TOP_CASES := $(foreach name,$(PROGRAMS) pagecross,$(foreach seed,$(HARNESS_SEEDS),random/$(name)_short/$(seed)))

# One directed case per line: test/program/seed[/+knob=value...]
TOP_DIRECTED_CASES := \
  older_redirect/interp_short/1 \
  older_redirect/dense_short/2 \
  older_redirect/sort_short/3 \
  serial_end_of_block/fencei_short/1 \
  serial_end_of_block/ecall_short/2 \
  consecutive_redirects/tree_short/1 \
  consecutive_redirects/recurse_short/2 \
  consecutive_redirects/interp_short/3 \
  s3_override/dense_short/1/+ctrl=0x3fe \
  s3_override/callret_short/2/+ctrl=0x3fe \
  s3_override/interp_short/3 \
  flush_btb/interp_short/1 \
  flush_btb/tree_short/2/+flush_mask=0xff \
  throughput/shortloop/1 \
  throughput/straight/1 \
  throughput/lockloop_short/1/+min_lpbuf_insns=10000 \
  fetch_fault_page/pagecross_short/1/+unmap=0x28/+min_faults_straddling=1 \
  fetch_fault_page/straight_short/2 \
  interrupt_before_call/callret_short/1 \
  interrupt_before_call/recurse_short/2 \
  context_reclaim/interp_short/1 \
  context_reclaim/callret_short/2 \
  reset_mid_traffic/interp_short/1 \
  reset_mid_traffic/dense_short/2 \
  reset_first_access/straight_short/1 \
  reset_first_access/loops_short/2

# Context isolation, and the direction and target predictors
TOP_DIRECTED_CASES += \
  isolation_user/isolate_short/1 \
  isolation_supervisor/isolate_short/2 \
  switch_in_flight/isolate_short/3 \
  reclaim_trained/isolate/1 \
  machine_context/isolate_short/4 \
  loop_trip/loopexit_short/1 \
  loop_trip/looptrip_short/1 \
  loop_break/loopbreak_short/1 \
  sc_reversal/scbias_short/1 \
  s4_meets_redirect/dispatch_short/1 \
  indirect_dispatch/dispatch_short/2 \
  tage_aging/aging_short/1 \
  callret_s4/callret_s4_short/1

# Throughput with ideal fetch and decode, with the loop buffer locked on lockloop, and accuracy on
# the full programs
PERF_CASES := perf_ipc/straight/1 perf_ipc/shortloop/1 perf_ipc/lockloop/1 \
  $(foreach name,interp tree sort fir hash loops recurse dense straddle callret,perf/$(name)/1)

# Array reads of the loop kernels with the loop buffer and filtering off (CTRL 0x27F), and BTB
# reads with way prediction off (CTRL 0x1FF)
PERF_CASES += perf/fir/1/+ctrl=0x27f perf/qmac/1 perf/qmac/1/+ctrl=0x27f \
  perf_ipc/straight/1/+ctrl=0x1ff perf/dense/1/+ctrl=0x1ff

# Throughput after the warmup on loops resident in the micro-BTB, with the loop buffer off (CTRL 0x37F)
PERF_CASES += perf_ipc/ubtbloop/1/+ctrl=0x37f

TOP_PROGRAMS := $(call PROG_OUTPUTS,$(PROG_SHORT) pagecross_short)
DIRECTED_PROGRAMS := $(call PROG_OUTPUTS,$(PROG_SHORT) pagecross_short shortloop straight isolate qmac \
  $(addsuffix _short,$(PROG_DIRECTED)))
PERF_PROGRAMS := $(call PROG_OUTPUTS,straight shortloop lockloop interp tree sort fir hash loops recurse \
  dense straddle callret qmac)
PERF_PROGRAMS += $(call PROG_OUTPUTS,ubtbloop)

# Build the harness on jobs of its own even under a parallel make, because every harness target
# waits for it and the other stages of a CI run would otherwise hold most of the job slots.
# Verilator leaves out its -j when it finds a job server in MAKEFLAGS, so that is cleared.
$(HARNESS_BIN): VERILATOR_BUILD_JOBS := -j $(JOBS)
$(HARNESS_BIN): VERILATE_ENV := MAKEFLAGS=
$(HARNESS_BIN): $(HARNESS_RTL) $(HARNESS_CPP) $(HARNESS_HDRS) $(HARNESS_MODEL_SRCS) $(MODEL_HDRS) \
  $(WAIVERS) dv/tb/top.mk
	@echo "harness: building $@"
	$(call verilate,$(HARNESS_OBJ),tb_top,--cc --exe -Wno-fatal -f $(FILELIST) $(HARNESS_CHECKERS) \
	  dv/tb/tb_top.sv \
	  $(abspath $(HARNESS_CPP)) $(HARNESS_MODEL_FLAGS) -CFLAGS -std=c++17 \
	  -CFLAGS -I$(abspath dv/tb) -CFLAGS -I$(abspath dv/model))

# Cases that fail for a reason listed in the README's known issues, one line per problem that the
# run must print: the case, then the text of its "problem:" line, with * for the figure reached.
# Such a case still runs, and it is reported as known only when the run ends with exactly these
# problems. A run stopped by a check (model, stream, assertion, watchdog) or a crash fails the
# target.
define KNOWN_ISSUE_CASES
loop_trip/loopexit_short/1                      conditional misses after the warmup: *, the test allows 2
lpbuf_mid_redirect/qmac_short/2                 back-end redirects of a replayed block while a served lock holds: *, the test needs 5
lpbuf_fencei/lpfence_short/1                    fence.i redirects that remove a served replay: *, the test needs 3
lpbuf_loop_override/lockloop_short/1            replayed blocks decode-redirected: *, the test needs 1
tage_flush_aging/aging_short/1                  tagged-table flushes during an aging pass: *, the test needs 2
random/qmac_short/3/+min_decode_over_closing=1  decode redirects that remove a closing block of an earlier lock in its S3 cycle: *, the test needs 1
endef
export KNOWN_ISSUE_CASES

# Cases that each target starts first, longest first, from the case times of make test
HARNESS_LONG_CASES := \
  tage_aging/agefill_short/1/+min_aging_writes=500 \
  tage_flush_aging/agefill_short/1 \
  tage_flush_aging/aging_short/1 \
  tage_aging/aging_short/1 \
  perf/sort/1 \
  lpbuf_mid_redirect/qmac/2 \
  lpbuf_loop_end/lockloop/1 \
  perf/interp/1 \
  perf/tree/1 \
  perf_ipc/tenloop/1/+ctrl=0x37f/+hit_latency=2 \
  perf_ipc/tenloop/1/+hit_latency=2 \
  perf/fir/1/+ctrl=0x27f \
  perf/hash/1 \
  perf/qmac/1 \
  perf/dense/1/+ctrl=0x1ff \
  s4_meets_redirect/dispatch_short/1 \
  perf/qmac/1/+ctrl=0x27f \
  lpbuf_straddle_cut/lpstraddle/1 \
  indirect_dispatch/dispatch_short/2 \
  perf_ipc/ubtbloop/1/+ctrl=0x37f

# Run cases given as test/program/seed[/+knob=value...], $(JOBS) at a time, and print the totals
harness_run = CASE_JOBS=$(JOBS) LONG_CASES="$(strip $(HARNESS_LONG_CASES))" dv/tb/run_cases.sh \
  $(2) $(HARNESS_BIN) $(PROG_BUILD) $(HARNESS_LOGS) $(1)
define harness_cases
	@$(call harness_run,$(1),$(2))
endef

TEST_TARGETS += test-top-selftest test-top test-top-directed perf
.PHONY: harness test-top-selftest test-top test-top-directed perf

harness: $(HARNESS_BIN)

test-top: $(HARNESS_BIN) $(TOP_PROGRAMS)
	$(call harness_cases,$(TOP_CASES),test-top)

test-top-directed: $(HARNESS_BIN) $(DIRECTED_PROGRAMS)
	$(call harness_cases,$(TOP_DIRECTED_CASES),test-top-directed)

# Print throughput and accuracy against the targets
perf: $(HARNESS_BIN) $(PERF_PROGRAMS)
	-$(call harness_cases,$(PERF_CASES),perf)
	@python3 dv/tb/perf_report.py --programs $(PROG_BUILD) --addr2line $(PROG_PREFIX)addr2line \
	  $(HARNESS_LOGS)/perf-*.log

# Check the harness against its behavioural front end, without the design, and check that
# every fault planted in that front end fails the run
STUB_BUGS := 1 2 3 4 5 6 7

test-top-selftest: $(HARNESS_BIN) $(TOP_PROGRAMS)
	@mkdir -p $(HARNESS_LOGS); passed=0; failed=0; \
	for name in $(PROGRAMS); do \
	  log=$(HARNESS_LOGS)/selftest-$$name.log; \
	  if $(HARNESS_BIN) +program=$(PROG_BUILD)/$${name}_short +stub=1 +model=0 +irq_rate=20 > $$log 2>&1; then \
	    passed=$$((passed + 1)); echo "test-top-selftest: $$name passes on the stub front end"; \
	  else \
	    failed=$$((failed + 1)); echo "test-top-selftest: $$name FAILED on the stub front end, see $$log"; \
	  fi; \
	done; \
	for bug in $(STUB_BUGS); do \
	  log=$(HARNESS_LOGS)/selftest-bug$$bug.log; \
	  if $(HARNESS_BIN) +program=$(PROG_BUILD)/interp_short +stub=1 +model=0 +stub_bug=$$bug > $$log 2>&1; then \
	    failed=$$((failed + 1)); echo "test-top-selftest: planted fault $$bug was NOT caught, see $$log"; \
	  else \
	    passed=$$((passed + 1)); echo "test-top-selftest: planted fault $$bug caught: $$(grep -h '^FAIL' $$log | cut -d']' -f2-)"; \
	  fi; \
	done; \
	echo "test-top-selftest: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Loop buffer: an exit with an older branch unresolved, the exit at the trip count, a redirect
# inside a replay, a second loop right after the first, fence.i and reset while locked, and the
# lock ended by a FLUSH command of another structure and by a CTRL write that clears a bit. The
# redirect inside a replay also runs on the full qmac, because the short one gives too few
# interrupts while a served lock holds, and fence.i also runs on fencelock, whose fence.i follows
# no mispredicted branch of its block.
TOP_DIRECTED_CASES += \
  lpbuf_older_exit/lpexit_short/1 \
  lpbuf_trip_exit/qmac_short/1 \
  lpbuf_mid_redirect/qmac_short/2 \
  lpbuf_mid_redirect/qmac/2 \
  lpbuf_back_to_back/qmac_short/3 \
  lpbuf_fencei/lpfence_short/1 \
  lpbuf_fencei/fencelock_short/1 \
  lpbuf_reset/qmac_short/4 \
  lpbuf_off/qmac_short/5/+ctrl=0x37f \
  lpbuf_flush_end/lockloop_short/1 \
  lpbuf_ctrl_end/lockloop_short/2

# Lookup filtering changes only the read counters: every program with CTRL.FILTER set and clear,
# with way prediction off in one pair and on in the other
FILTER_PROGRAMS := $(PROGRAMS) pagecross qmac lpexit lpfence lockloop
FILTER_CASES := $(foreach name,$(FILTER_PROGRAMS),$(foreach ctrl,0x1ff 0x0ff 0x3ff 0x2ff, \
  filter_equiv/$(name)_short/1/+ctrl=$(ctrl)))

# Programs whose runs differ as a known issue in the README, one line each: the program, then
# every field of the comparison in which its pairs differ (none today)
define FILTER_KNOWN_ISSUES
endef
export FILTER_KNOWN_ISSUES

TEST_TARGETS += test-filter
.PHONY: test-filter
test-filter: $(HARNESS_BIN) $(call PROG_OUTPUTS,$(addsuffix _short,$(FILTER_PROGRAMS)))
	@status=0; $(call harness_run,$(FILTER_CASES),test-filter) || status=1; \
	python3 dv/tb/compare_filter.py $(HARNESS_LOGS)/test-filter-*.log || status=1; \
	exit $$status

# Structures that CTRL turns off must be neither read nor written
TOP_DIRECTED_CASES += \
  random/straddle_short/5/+ctrl=0x3fd \
  random/callret_short/5/+ctrl=0x3c0

# Short run of redirects, overrides, faults, flushes and resets for the mutant runs. Every case is
# also in TOP_CASES or TOP_DIRECTED_CASES, so the target stays out of TEST_TARGETS.
TOP_SMOKE_CASES := \
  older_redirect/interp_short/1 \
  older_redirect/dense_short/2 \
  consecutive_redirects/recurse_short/2 \
  consecutive_redirects/interp_short/3 \
  s3_override/dense_short/1/+ctrl=0x3fe \
  s3_override/callret_short/2/+ctrl=0x3fe \
  flush_btb/interp_short/1 \
  fetch_fault_page/pagecross_short/1/+unmap=0x28/+min_faults_straddling=1 \
  serial_end_of_block/fencei_short/1 \
  interrupt_before_call/recurse_short/2 \
  context_reclaim/interp_short/1 \
  reset_mid_traffic/interp_short/1 \
  reset_first_access/loops_short/2 \
  throughput/shortloop/1 \
  random/straddle_short/1 \
  random/hash_short/1 \
  random/straddle_short/5/+ctrl=0x3fd \
  random/callret_short/5/+ctrl=0x3c0
SMOKE_PROGRAMS := $(call PROG_OUTPUTS,$(sort $(foreach spec,$(TOP_SMOKE_CASES),$(word 2,$(subst /, ,$(spec))))))

.PHONY: test-top-smoke
test-top-smoke: $(HARNESS_BIN) $(SMOKE_PROGRAMS)
	$(call harness_cases,$(TOP_SMOKE_CASES),test-top-smoke)

# Predecode rule 4: a partial-tag false hit predicts a 16-bit jump at parcel 15 of a block whose
# parcel 15 starts a 32-bit instruction
$(eval $(call PROG_RULES,falsehit))
.SECONDARY: $(call PROG_OUTPUTS,falsehit falsehit_short)
test-top-directed: $(call PROG_OUTPUTS,falsehit_short)
TOP_DIRECTED_CASES += decode_last_parcel/falsehit_short/1

# Loop-count restores in the retire cycle of the older record of the same loop entry, with
# CTRL.LOOP set and cleared in turn
$(eval $(call PROG_RULES,looprestore))
.SECONDARY: $(call PROG_OUTPUTS,looprestore looprestore_short)
test-top-directed: $(call PROG_OUTPUTS,looprestore_short)
TOP_DIRECTED_CASES += \
  loop_restore_retire/looprestore_short/1 \
  loop_restore_retire/looprestore_short/2

# Loop-buffer locks ended by a FLUSH command and a CTRL write of the loop predictor itself, and a
# loop-buffer flush while decode is held and up to 32 replayed blocks wait in the FTQ
TOP_DIRECTED_CASES += \
  lpbuf_loop_end/lockloop/1 \
  lpbuf_flush_waiting/lockloop_short/1 \
  lpbuf_flush_waiting/qmac_short/1
test-top-directed: $(call PROG_OUTPUTS,lockloop)

# CTRL.LOOP cleared for three cycles at a random point of a served replay, so that replayed blocks
# reach S3 with the bit clear and are overridden
TOP_DIRECTED_CASES += \
  lpbuf_loop_override/lockloop_short/1 \
  lpbuf_loop_override/qmac_short/1

# CTRL.LOOP, or CTRL.RAS on the second line, cleared for three cycles in the S2 cycle of a replayed
# closing block, some of them with the next block already fired as a replay. The FTQ stays full
# while lockloop replays, so S1 fires there only after a retire and seldom right behind the
# closing block, and that line needs no write with a replayed block behind.
TOP_DIRECTED_CASES += \
  lpbuf_closing_s2/qmac_short/1 \
  lpbuf_closing_s2/qmac_short/2/+lpbuf_end_bit=6 \
  lpbuf_closing_s2/lockloop_short/1/+min_lpbuf_closing_s2_behind=0

# COUNT_CLEAR writes 254 to 260 cycles apart, so that some meet the carry of CYCLES into its high
# part, each followed by reads of CYCLES and COMMIT_INSNS
TOP_DIRECTED_CASES += \
  count_clear/interp_short/1 \
  count_clear/dense_short/2

# A FLUSH of the tagged tables right after an aging write, so that the flush ends a running pass
TOP_DIRECTED_CASES += tage_flush_aging/aging_short/1

# Interrupts before a 32-bit instruction at parcel 15 of a replayed block
$(eval $(call PROG_RULES,lpstraddle))
.SECONDARY: $(call PROG_OUTPUTS,lpstraddle lpstraddle_short)
test-top-directed: $(call PROG_OUTPUTS,lpstraddle)
TOP_DIRECTED_CASES += lpbuf_straddle_cut/lpstraddle/1

# Decode redirects that remove, in its S3 cycle, a block that closed an earlier lock
TOP_DIRECTED_CASES += \
  random/qmac_short/1/+min_decode_over_closing=1 \
  random/qmac_short/3/+min_decode_over_closing=1

# Tagged-table aging: branches that only the 256-bit table predicts, more than it holds, so that
# allocations fail often enough for aging passes in a short run
$(eval $(call PROG_RULES,agefill))
.SECONDARY: $(call PROG_OUTPUTS,agefill agefill_short)
test-top-directed: $(call PROG_OUTPUTS,agefill_short)
TOP_DIRECTED_CASES += \
  tage_aging/agefill_short/1/+min_aging_writes=500 \
  tage_flush_aging/agefill_short/1

# Loop of a 16-parcel block of nine instructions and a block holding only its 16-bit closing
# branch, with fetch latency 2, run with the loop buffer off and locked
TOP_DIRECTED_CASES += \
  throughput/tenloop_short/1/+ctrl=0x37f/+hit_latency=2 \
  throughput/tenloop_short/1/+hit_latency=2/+min_lpbuf_locks=20/+min_locked_ipc_x100=350
PERF_CASES += perf_ipc/tenloop/1/+ctrl=0x37f/+hit_latency=2 perf_ipc/tenloop/1/+hit_latency=2
test-top-directed: $(call PROG_OUTPUTS,tenloop_short)
perf: $(call PROG_OUTPUTS,tenloop)

# Called loops of 33, 63 and 64 32-bit instructions, whose bodies of 66, 126 and 128 parcels in
# five and eight blocks must lock and replay
TOP_DIRECTED_CASES += \
  lpbuf_body/lpbody33_short/1 \
  lpbuf_body/lpbody63_short/1 \
  lpbuf_body/lpbody64_short/1
test-top-directed: $(call PROG_OUTPUTS,lpbody33_short lpbody63_short lpbody64_short)

# Two functions of one 512 KiB region whose entry blocks share a BTB set, called in turn, with no
# decode redirect allowed after the warmup
PROG_LINK_sameset := $(PROG_DIR)/sameset.ld
$(eval $(call PROG_RULES,sameset))
.SECONDARY: $(call PROG_OUTPUTS,sameset sameset_short)
test-top-directed: $(call PROG_OUTPUTS,sameset_short)
TOP_DIRECTED_CASES += btb_same_set/sameset_short/1

# An indirect jump to three targets in turn, which the indirect tables predict, with no BTB write
# allowed after the warmup
$(eval $(call PROG_RULES,ijump))
.SECONDARY: $(call PROG_OUTPUTS,ijump ijump_short)
test-top-directed: $(call PROG_OUTPUTS,ijump_short)
TOP_DIRECTED_CASES += indirect_correct/ijump_short/1

# LOOP_WRITES against the model's loop table, with cycles in which all 32 entries age and FLUSH
# writes of the loop predictor while every entry is valid
$(eval $(call PROG_RULES,loopfill))
.SECONDARY: $(call PROG_OUTPUTS,loopfill loopfill_short)
test-top-directed: $(call PROG_OUTPUTS,loopfill_short)
TOP_DIRECTED_CASES += loop_writes_full/loopfill_short/1

# CTRL writes that clear CTRL.UBTB in the S3 cycle in which the loop buffer locks
$(eval $(call PROG_RULES,lockctrl))
.SECONDARY: $(call PROG_OUTPUTS,lockctrl lockctrl_short)
test-top-directed: $(call PROG_OUTPUTS,lockctrl_short)
TOP_DIRECTED_CASES += ctrl_at_lock/lockctrl_short/1

# Returns within two blocks of their call, and a return straight into a return, all hitting the
# micro-BTB, where no S3 override is allowed after the warmup
$(eval $(call PROG_RULES,leafret))
.SECONDARY: $(call PROG_OUTPUTS,leafret leafret_short)
test-top-directed: $(call PROG_OUTPUTS,leafret_short)
TOP_DIRECTED_CASES += \
  near_return/leafret_short/1 \
  near_return/leafret_short/2

# S3 overrides from a loop direction in the cycle of a decode redirect: jumps that miss the BTB,
# each followed in address order by a short counted loop that the prediction runs on into
$(eval $(call PROG_RULES,jumploop))
.SECONDARY: $(call PROG_OUTPUTS,jumploop jumploop_short)
test-top-directed: $(call PROG_OUTPUTS,jumploop_short)
TOP_DIRECTED_CASES += \
  loop_meets_decode/jumploop_short/1 \
  random/jumploop_short/2/+min_s3_loop_with_decode=20

# Loop trainings at retire in the cycle in which a FLUSH of the loop predictor clears the table
$(eval $(call PROG_RULES,randtrip))
.SECONDARY: $(call PROG_OUTPUTS,randtrip randtrip_short)
test-top-directed: $(call PROG_OUTPUTS,randtrip_short)
TOP_DIRECTED_CASES += loop_clear_retire/randtrip_short/1
