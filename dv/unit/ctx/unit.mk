# Context reclaim and BTB training port unit test

CTX_UNIT_DIR := $(BUILD_DIR)/unit/ctx
CTX_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_sram_sp.sv rtl/ol_clock_gate.sv rtl/ol_ctl_counters.sv rtl/ol_ctl.sv \
  rtl/ol_btb_region.sv rtl/ol_btb.sv rtl/ol_ubtb.sv rtl/ol_ras.sv dv/unit/ctx/tb_ctx.sv

TEST_TARGETS += test-unit-ctx

.PHONY: test-unit-ctx
test-unit-ctx:
	$(call verilate,$(CTX_UNIT_DIR),tb_ctx,--binary --timing $(CTX_UNIT_SOURCES))
	$(CTX_UNIT_DIR)/Vtb_ctx $(SIM_RUN_FLAGS)
