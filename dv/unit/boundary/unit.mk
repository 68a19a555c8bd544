# Back-end port timing test on the top level

BOUNDARY_UNIT_DIR := $(BUILD_DIR)/unit/boundary

TEST_TARGETS += test-unit-boundary

.PHONY: test-unit-boundary
test-unit-boundary:
	$(call verilate,$(BOUNDARY_UNIT_DIR),tb_boundary,--binary --timing -f $(FILELIST) dv/unit/boundary/tb_boundary.sv)
	$(BOUNDARY_UNIT_DIR)/Vtb_boundary $(SIM_RUN_FLAGS)
