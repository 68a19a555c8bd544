# Loop buffer sequencer unit test
LPBUF_UNIT_DIR := $(BUILD_DIR)/unit/lpbuf
LPBUF_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_pred_lpbuf.sv dv/unit/lpbuf/tb_pred_lpbuf.sv

TEST_TARGETS += test-unit-lpbuf
.PHONY: test-unit-lpbuf
test-unit-lpbuf:
	$(call verilate,$(LPBUF_UNIT_DIR),tb_pred_lpbuf,--binary --timing $(LPBUF_UNIT_SOURCES))
	$(LPBUF_UNIT_DIR)/Vtb_pred_lpbuf $(SIM_RUN_FLAGS)
