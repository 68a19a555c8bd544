# Loop buffer sequencer and loop storage unit tests
LPBUF_UNIT_DIR := $(BUILD_DIR)/unit/lpbuf
LPBUF_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_pred_lpbuf.sv rtl/ol_ctl_counters.sv rtl/ol_ctl.sv \
  dv/unit/lpbuf/tb_pred_lpbuf.sv
LPBUF_STORE_DIR := $(BUILD_DIR)/unit/lpbuf_store
LPBUF_STORE_SOURCES := rtl/ol_pkg.sv rtl/ol_clock_gate.sv rtl/ol_lpbuf.sv dv/unit/lpbuf/tb_lpbuf_store.sv

TEST_TARGETS += test-unit-lpbuf
.PHONY: test-unit-lpbuf
test-unit-lpbuf:
	$(call verilate,$(LPBUF_UNIT_DIR),tb_pred_lpbuf,--binary --timing $(LPBUF_UNIT_SOURCES))
	$(LPBUF_UNIT_DIR)/Vtb_pred_lpbuf $(SIM_RUN_FLAGS)
	$(call verilate,$(LPBUF_STORE_DIR),tb_lpbuf_store,--binary --timing $(LPBUF_STORE_SOURCES))
	$(LPBUF_STORE_DIR)/Vtb_lpbuf_store $(SIM_RUN_FLAGS)
