# Return stack and history restore unit test
RAS_UNIT_DIR := $(BUILD_DIR)/unit/ras
RAS_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_regfile.sv rtl/ol_clock_gate.sv rtl/ol_ras.sv rtl/ol_hist.sv dv/unit/ras/tb_ras.sv

TEST_TARGETS += test-unit-ras
.PHONY: test-unit-ras
# Build at -O1, as the run takes ten times longer without optimization
test-unit-ras: SIM_CXX_OPT := -O1
test-unit-ras:
	$(call verilate,$(RAS_UNIT_DIR),tb_ras,--binary --timing $(RAS_UNIT_SOURCES))
	$(RAS_UNIT_DIR)/Vtb_ras $(SIM_RUN_FLAGS)
