# Prediction stage S2 unit test

PRED_S2_UNIT_DIR := $(BUILD_DIR)/unit/pred_s2
PRED_S2_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_pred_s2.sv dv/unit/pred_s2/tb_pred_s2.sv

TEST_TARGETS += test-unit-pred-s2

.PHONY: test-unit-pred-s2
test-unit-pred-s2:
	$(call verilate,$(PRED_S2_UNIT_DIR),tb_pred_s2,--binary --timing $(PRED_S2_UNIT_SOURCES))
	$(PRED_S2_UNIT_DIR)/Vtb_pred_s2 $(SIM_RUN_FLAGS)
