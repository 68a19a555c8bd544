# Fetch target queue unit test

FTQ_UNIT_DIR := $(BUILD_DIR)/unit/ftq
FTQ_UNIT_SOURCES := rtl/ol_pkg.sv rtl/ol_regfile.sv rtl/ol_ftq_fetch.sv rtl/ol_ftq_redirect.sv rtl/ol_ftq_outcome.sv rtl/ol_ftq_commit.sv \
  rtl/ol_ftq.sv dv/formal/ol_ftq_checker.sv dv/formal/ol_ftq_bind.sv dv/unit/ftq/tb_ftq.sv

TEST_TARGETS += test-unit-ftq

.PHONY: test-unit-ftq
test-unit-ftq:
	$(call verilate,$(FTQ_UNIT_DIR),tb_ftq,--binary --timing $(FTQ_UNIT_SOURCES))
	$(FTQ_UNIT_DIR)/Vtb_ftq $(SIM_RUN_FLAGS)
