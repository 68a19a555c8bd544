# Direction predictor unit test
TAGE_UNIT_DIR := $(BUILD_DIR)/unit/tage
TAGE_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_sram_sp.sv rtl/ol_clock_gate.sv rtl/ol_tage_table.sv rtl/ol_tage.sv \
  dv/unit/tage/tb_tage.sv

TEST_TARGETS += test-unit-tage
.PHONY: test-unit-tage
test-unit-tage:
	$(call verilate,$(TAGE_UNIT_DIR),tb_tage,--binary --timing $(TAGE_UNIT_SOURCES))
	$(TAGE_UNIT_DIR)/Vtb_tage $(SIM_RUN_FLAGS)
