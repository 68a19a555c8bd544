# Loop predictor and corrector unit test
SC_LOOP_UNIT_DIR := $(BUILD_DIR)/unit/sc_loop
SC_LOOP_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_sram_sp.sv rtl/ol_clock_gate.sv rtl/ol_loop.sv rtl/ol_sc.sv rtl/ol_sc_loop.sv \
  dv/unit/sc_loop/tb_sc_loop.sv

TEST_TARGETS += test-unit-sc-loop
.PHONY: test-unit-sc-loop
# Build at -O1, as the run takes ten times longer without optimization
test-unit-sc-loop: SIM_CXX_OPT := -O1
test-unit-sc-loop:
	$(call verilate,$(SC_LOOP_UNIT_DIR),tb_sc_loop,--binary --timing $(SC_LOOP_UNIT_SOURCES))
	$(SC_LOOP_UNIT_DIR)/Vtb_sc_loop $(SIM_RUN_FLAGS)
