# Back-end port timing test on the top level

BOUNDARY_UNIT_DIR := $(BUILD_DIR)/unit/boundary
BOUNDARY_BIN := $(BOUNDARY_UNIT_DIR)/Vtb_boundary

# Illegal back-end traffic, each case as name:assertion that must stop its run
BOUNDARY_ILLEGAL := commit_removed:CommitNotRemoved_A redirect_committed:RedirectNotCommitted_A

# Run one illegal case: $(call boundary_illegal,<name>,<assertion>,<log>,<extra run flags>)
# The run passes only when it stops and its first error is the named assertion.
boundary_illegal = $(BOUNDARY_BIN) $(SIM_RUN_FLAGS) +illegal=$(1) $(4) > $(3) 2>&1; status=$$?; \
  first=$$(grep -m1 -E '%(Error|Fatal)' $(3)); \
  grep -q "^illegal $(1): .* offered at cycle" $(3) && [ $$status -ne 0 ] && \
  grep -qE "Assertion failed in [^ ]*\.$(2):" <<< "$$first"

TEST_TARGETS += test-unit-boundary

.PHONY: test-unit-boundary
test-unit-boundary:
	$(call verilate,$(BOUNDARY_UNIT_DIR),tb_boundary,--binary --timing -f $(FILELIST) dv/unit/boundary/tb_boundary.sv)
	$(BOUNDARY_BIN) $(SIM_RUN_FLAGS)
	@for entry in $(BOUNDARY_ILLEGAL); do \
	  name=$${entry%%:*}; assertion=$${entry##*:}; log=$(BOUNDARY_UNIT_DIR)/illegal-$$name.log; \
	  echo "test-unit-boundary: illegal $$name, expecting $$assertion to stop the run"; \
	  if $(call boundary_illegal,$$name,$$assertion,$$log,); then \
	    echo "test-unit-boundary: $$name stopped by $$assertion"; \
	  else \
	    echo "test-unit-boundary: $$name FAILED, $$assertion did not stop the run, see $$log"; exit 1; \
	  fi; \
	  log=$(BOUNDARY_UNIT_DIR)/illegal-$$name-noassert.log; \
	  if $(call boundary_illegal,$$name,$$assertion,$$log,+verilator+noassert); then \
	    echo "test-unit-boundary: $$name FAILED, the check passed with assertions off, see $$log"; exit 1; \
	  else \
	    echo "test-unit-boundary: $$name with assertions off is rejected"; \
	  fi; \
	done
