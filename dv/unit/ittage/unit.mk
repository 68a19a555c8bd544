# Indirect tables unit test
ITTAGE_UNIT_DIR := $(BUILD_DIR)/unit/ittage
ITTAGE_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_sram_sp.sv rtl/ol_clock_gate.sv rtl/ol_ittage.sv dv/unit/ittage/tb_ittage.sv

TEST_TARGETS += test-unit-ittage
.PHONY: test-unit-ittage
test-unit-ittage:
	$(call verilate,$(ITTAGE_UNIT_DIR),tb_ittage,--binary --timing $(ITTAGE_UNIT_SOURCES))
	$(ITTAGE_UNIT_DIR)/Vtb_ittage $(SIM_RUN_FLAGS)
