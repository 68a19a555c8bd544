# Update engine unit test

UPDATE_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_regfile.sv rtl/ol_update_port.sv rtl/ol_update_btb.sv \
  rtl/ol_update_bim.sv rtl/ol_update_tage.sv rtl/ol_update_sc.sv rtl/ol_update_itt.sv \
  rtl/ol_update.sv dv/formal/ol_update_checker.sv dv/formal/ol_update_bind.sv \
  dv/formal/ol_progress_checker.sv dv/formal/ol_progress_bind.sv \
  dv/unit/update/tb_update.sv

TEST_TARGETS += test-unit-update

.PHONY: test-unit-update
test-unit-update:
	$(call verilate,$(BUILD_DIR)/unit/update,tb_update,--binary --timing $(UPDATE_UNIT_SOURCES))
	$(BUILD_DIR)/unit/update/Vtb_update $(SIM_RUN_FLAGS)
