# Predecode and instruction buffer unit test

PREDEC_UNIT_DIR := $(BUILD_DIR)/unit/predec
PREDEC_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_clock_gate.sv rtl/ol_predec_insn.sv rtl/ol_predec_scan.sv rtl/ol_predec_lanes.sv rtl/ol_predec.sv rtl/ol_ibuf.sv rtl/ol_lpbuf.sv \
  dv/unit/predec/tb_predec.sv

TEST_TARGETS += test-unit-predec

.PHONY: test-unit-predec
test-unit-predec:
	$(call verilate,$(PREDEC_UNIT_DIR),tb_predec,--binary --timing $(PREDEC_UNIT_SOURCES))
	$(PREDEC_UNIT_DIR)/Vtb_predec $(SIM_RUN_FLAGS)
