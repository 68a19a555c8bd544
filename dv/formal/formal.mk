# Formal proofs

FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_SRC := $(FORMAL_DIR)/src
FORMAL_JOBS ?= $(JOBS)

# Tasks as <file in dv/formal without .sby>:<task>, listed in this order in the summary
FORMAL_RUNS := ol_update:rules ol_update:queue ol_update:btb ol_update:bim ol_update:sc \
  ol_update:tage ol_update:itt ol_ftq:ftq ol_ftq:ftq_cover ol_ftq:ftq_need ol_ibuf:ibuf ol_ibuf:ibuf_cover \
  ol_loop:slot_free ol_loop:slot_free_cover \
  $(addprefix ol_progress:progress_,btb bim sc tage0 tage1 tage2 tage3 tage4 tage5 itt0 itt1 itt2)

# Start the longest tasks first, so that the short ones fill the other jobs around them
FORMAL_LONG := ol_ibuf:ibuf ol_loop:slot_free_cover ol_loop:slot_free ol_update:tage ol_ftq:ftq_need
FORMAL_TASKS := $(addprefix formal-task/,$(subst :,/,$(FORMAL_LONG) \
  $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS))))

# Package that the FTQ and instruction buffer proofs read in place of the shipped one
# Both take the width of their block IDs from the package, so the proof package sets ftq_entries
# to 4.
export OL_FORMAL_FTQ_PKG := $(abspath $(FORMAL_SRC))/ol_pkg.sv

.PHONY: formal formal-sources $(FORMAL_TASKS)

formal-sources:
	@mkdir -p $(FORMAL_SRC)
	@echo "formal: writing the proof package with ftq_entries 4 to $(OL_FORMAL_FTQ_PKG)"
	sed 's/ftq_entries: 32,/ftq_entries: 4,/' rtl/ol_pkg.sv > $(OL_FORMAL_FTQ_PKG)
	@grep -q 'ftq_entries: 4,' $(OL_FORMAL_FTQ_PKG) || \
	  { echo "formal: rtl/ol_pkg.sv no longer sets ftq_entries to 32" >&2; exit 1; }

# Run one task and write its summary row: method from the task's mode and depth, result, time
$(FORMAL_TASKS): formal-task/%: formal-sources
	@sby_name=$(word 1,$(subst /, ,$*)); task=$(word 2,$(subst /, ,$*)); \
	sby_file=dv/formal/$$sby_name.sby; log=$(FORMAL_DIR)/$$task.log; start=$$(date +%s); \
	echo "formal: $$sby_name.sby task $$task, log in $$log"; \
	( cd dv/formal && TMPDIR=/tmp sby -f -d $(abspath $(FORMAL_DIR))/$$task \
	  $$sby_name.sby $$task ) > $$log 2>&1 || true; \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -n 1); \
	mode=$$(sed -n "s/^\($$task: \)\?mode \(.*\)/\2/p" $$sby_file | tail -n 1); \
	depth=$$(sed -n "s/^\($$task: \)\?depth \(.*\)/\2/p" $$sby_file | tail -n 1); \
	case "$$mode" in \
	  prove) method="complete, induction $$depth";; \
	  cover) method="cover, $$depth cycles";; \
	  *) method="bounded, $$depth cycles";; \
	esac; \
	printf "%-14s %-24s %-8s %6d\n" $$task "$$method" "$${result:-ERROR}" \
	  $$(( $$(date +%s) - start )) > $(FORMAL_DIR)/$$task.row; \
	if [ "$$result" = PASS ]; then echo "formal: $$task passed"; \
	else echo "formal: $$task $${result:-ERROR}"; tail -n 5 $$log; fi

# Run the tasks FORMAL_JOBS at a time, keep going past a failure, then list each task's result
formal:
	@rm -f $(FORMAL_DIR)/*.row; start=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(FORMAL_TASKS) || true; \
	summary=$(FORMAL_DIR)/summary.txt; failed=""; \
	printf "%-14s %-24s %-8s %6s\n" Task Method Result Time/s > $$summary; \
	for run in $(FORMAL_RUNS); do \
	  task=$${run##*:}; row=$(FORMAL_DIR)/$$task.row; \
	  if [ -f $$row ]; then cat $$row >> $$summary; \
	  else printf "%-14s %-24s %-8s %6s\n" $$task - ERROR - >> $$summary; fi; \
	  grep -q ' PASS ' $$row 2>/dev/null || failed="$$failed $$task"; \
	done; \
	echo "formal: $(words $(FORMAL_RUNS)) tasks, $(FORMAL_JOBS) at a time, $$(( $$(date +%s) - start )) s" \
	  >> $$summary; \
	cat $$summary; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed" >&2; exit 1; fi; \
	echo "formal: every proof passed, summary in $$summary"
