# Formal proofs

FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_SBY := dv/formal/ol_update.sby
FORMAL_TASKS := rules queue btb bim sc tage itt

.PHONY: formal

# Run every task, keep going past a failure, then list each task's result and time
formal:
	@mkdir -p $(FORMAL_DIR); failed=""; summary=$(FORMAL_DIR)/summary.txt; \
	printf "%-8s %-24s %-8s %6s\n" Task Method Result Time/s > $$summary; \
	for task in $(FORMAL_TASKS); do \
	  log=$(FORMAL_DIR)/$$task.log; start=$$(date +%s); \
	  echo "formal: ol_update task $$task, log in $$log"; \
	  ( cd $(dir $(FORMAL_SBY)) && TMPDIR=/tmp sby -f -d $(abspath $(FORMAL_DIR))/$$task \
	    $(notdir $(FORMAL_SBY)) $$task ) > $$log 2>&1 || true; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -n 1); \
	  mode=$$(sed -n "s/^\($$task: \)\?mode \(.*\)/\2/p" $(FORMAL_SBY) | tail -n 1); \
	  depth=$$(sed -n "s/^$$task: depth \(.*\)/\1/p" $(FORMAL_SBY)); \
	  if [ "$$mode" = prove ]; then method="complete, induction $$depth"; \
	  else method="bounded, $$depth cycles"; fi; \
	  printf "%-8s %-24s %-8s %6d\n" $$task "$$method" "$${result:-ERROR}" \
	    $$(( $$(date +%s) - start )) >> $$summary; \
	  if [ "$$result" = PASS ]; then echo "formal: $$task passed"; \
	  else failed="$$failed $$task"; echo "formal: $$task $${result:-ERROR}"; tail -n 5 $$log; fi; \
	done; \
	cat $$summary; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed" >&2; exit 1; fi; \
	echo "formal: every proof passed, summary in $$summary"
