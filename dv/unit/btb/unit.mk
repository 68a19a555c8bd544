# BTB unit test
BTB_UNIT_DIR := $(BUILD_DIR)/unit/btb
BTB_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_sram_sp.sv rtl/ol_clock_gate.sv rtl/ol_btb_region.sv rtl/ol_btb.sv dv/unit/btb/tb_btb.sv

TEST_TARGETS += test-unit-btb
.PHONY: test-unit-btb
test-unit-btb:
	$(call verilate,$(BTB_UNIT_DIR),tb_btb,--binary --timing $(BTB_UNIT_SOURCES))
	$(BTB_UNIT_DIR)/Vtb_btb $(SIM_RUN_FLAGS)
