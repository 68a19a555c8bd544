# Gate-level check of synthesized units

# Units
# Each unit of GATE_UNITS names its module, the unit testbench that drives it, the sources of
# that testbench with the unit's RTL left out, and the outputs that may stay unknown after reset.
# A unit without a testbench takes the reset check only.
GATE_UNITS ?= ittage hist ras ubtb predec sc_loop lpbuf ibuf ctl tage update backend_reg btb ftq
GATE_ctl_MODULE := ol_ctl
GATE_ctl_TB := tb_ctx
GATE_ctl_RTL = $(CTX_UNIT_SOURCES)
GATE_ctl_SOURCES = $(filter-out rtl/ol_ctl.sv rtl/ol_ctl_counters.sv,$(CTX_UNIT_SOURCES))
GATE_ctl_DATA := csr_rsp_o reclaim_ctx_o

# The grant and read-valid bits that lead each update response are control bits
GATE_tage_MODULE := ol_tage
GATE_tage_TB := tb_tage
GATE_tage_RTL = $(TAGE_UNIT_SOURCES)
GATE_tage_SOURCES = $(filter-out rtl/ol_sram_sp.sv rtl/ol_tage_table.sv rtl/ol_tage.sv,$(TAGE_UNIT_SOURCES))
GATE_tage_DATA := rsp_o upd_rsp_o[47:0] tage_upd_rsp_o[42:0] tage_upd_rsp_o[87:45] \
  tage_upd_rsp_o[132:90] tage_upd_rsp_o[177:135] tage_upd_rsp_o[222:180] tage_upd_rsp_o[267:225] \
  wr_row_o wr_pred_o wr_hyst_o tage_wr_row_o tage_wr_data_o

GATE_ittage_MODULE := ol_ittage
GATE_ittage_TB := tb_ittage
GATE_ittage_RTL = $(ITTAGE_UNIT_SOURCES)
GATE_ittage_SOURCES = $(filter-out rtl/ol_sram_sp.sv rtl/ol_ittage.sv,$(ITTAGE_UNIT_SOURCES))
GATE_ittage_DATA := upd_rsp_o[42:0] upd_rsp_o[95:53] upd_rsp_o[148:106]

# The return stack test drives ol_hist and ol_ras together, so each of them runs on its netlist
# beside the RTL of the other
GATE_hist_MODULE := ol_hist
GATE_hist_TB := tb_ras
GATE_hist_RTL = $(RAS_UNIT_SOURCES)
GATE_hist_SOURCES = $(filter-out rtl/ol_regfile.sv rtl/ol_hist.sv,$(RAS_UNIT_SOURCES))
GATE_hist_DATA :=
GATE_hist_RTL_OPT := -O1
GATE_hist_NETLIST_OPT := -O1

GATE_ras_MODULE := ol_ras
GATE_ras_TB := tb_ras
GATE_ras_RTL = $(RAS_UNIT_SOURCES)
GATE_ras_SOURCES = $(filter-out rtl/ol_ras.sv,$(RAS_UNIT_SOURCES))
GATE_ras_DATA :=
GATE_ras_RTL_OPT := -O1
GATE_ras_NETLIST_OPT := -O1

# The context test reads the entries of ol_ubtb and the loop test the loop table of ol_sc_loop
# by hierarchical name, which their netlists do not keep, so these two take the reset check only
GATE_ubtb_MODULE := ol_ubtb
GATE_ubtb_DATA :=

GATE_sc_loop_MODULE := ol_sc_loop
GATE_sc_loop_DATA := sc_upd_rsp_o[31:0]

# The loop buffer's data outputs are the stored parcels it loads
GATE_lpbuf_MODULE := ol_lpbuf
GATE_lpbuf_TB := tb_lpbuf_store
GATE_lpbuf_RTL = $(LPBUF_STORE_SOURCES)
GATE_lpbuf_SOURCES = $(filter-out rtl/ol_lpbuf.sv,$(LPBUF_STORE_SOURCES))
GATE_lpbuf_DATA := rep_load_data_o

# The instruction buffer runs the predecode test beside the RTL of the other units, and its data
# outputs are the payloads of its lanes to decode
GATE_ibuf_MODULE := ol_ibuf
GATE_ibuf_TB := tb_predec
GATE_ibuf_RTL = $(PREDEC_UNIT_SOURCES)
GATE_ibuf_SOURCES = $(filter-out rtl/ol_ibuf.sv,$(PREDEC_UNIT_SOURCES))
GATE_ibuf_DATA := dec_o

# The data outputs of predecode are the payloads of its valid outputs and the length of the
# replayed block, which the loop buffer compares only while it holds a loop. The predecode test
# drives ol_predec beside the RTL of ol_ibuf and ol_lpbuf.
GATE_predec_MODULE := ol_predec
GATE_predec_TB := tb_predec
GATE_predec_RTL = $(PREDEC_UNIT_SOURCES)
GATE_predec_SOURCES = $(filter-out rtl/ol_predec%,$(PREDEC_UNIT_SOURCES))
GATE_predec_DATA := dec_redir_o upd_o cap_len_o cap_ok_o cap_parcels_o rep_len_o out_o

# The update queue checkers are bound to internal signals of ol_update, so the netlist view runs
# the update test without them and the line that they print is left out of the comparison. The
# region table key is used only with a BTB write.
GATE_update_MODULE := ol_update
GATE_update_TB := tb_update
GATE_update_RTL = $(UPDATE_UNIT_SOURCES)
GATE_update_SOURCES = $(filter-out rtl/ol_regfile.sv rtl/ol_update% dv/formal/%,$(UPDATE_UNIT_SOURCES))
GATE_update_DATA := region_upper_o region_ctx_o
GATE_update_IGNORE := ^checker:

# The BTB and FTQ tests read internal registers by hierarchical name, and ol_pred and
# ol_backend_reg have no unit test of their own, so these four take the reset check only. The
# BTB's training response carries the entries read from the array between its set and valid bits.
GATE_btb_MODULE := ol_btb
GATE_btb_DATA := upd_rsp_o[359:4]

# The data outputs of the FTQ are the payloads of its fetch, prefetch, update and view ports
GATE_ftq_MODULE := ol_ftq
GATE_ftq_DATA := fetch_req_o prefetch_o view_pred_o view_mark_o view_ctx_o view_next_start_o \
  upd_replay_o upd_o

# The payload outputs of ol_pred are not listed yet, so its reset check fails on them and the
# unit is left out of GATE_UNITS
GATE_pred_MODULE := ol_pred
GATE_pred_DATA :=

# The data outputs of the back-end register stage are the payloads of its valid outputs
GATE_backend_reg_MODULE := ol_backend_reg
GATE_backend_reg_DATA := redir_o resolve_o commit_o

# The whole design takes the reset check only, on the netlist of make synth. Yosys flattens it
# onto the cell functions first, because Icarus with the platform's cell models needs more than
# 5 GB for it. Icarus then elaborates it in about 3 GB, but its code generator looks every net up
# among the million nets of the one flat module, and it did not finish in 15 minutes.
GATE_bpu_MODULE := ol_bpu
GATE_bpu_WHOLE := 1
GATE_bpu_NETLIST ?= $(SYNTH_DIR)/flow/results/asap7/ol_bpu/base/1_2_yosys.v
GATE_bpu_DATA := fetch_req_o prefetch_o dec_o csr_rsp_o trace_o

# Build settings
# The netlist view is built with its code split into small functions and files, so that the
# compiler never sees one huge function. The RTL view is built at the level of its unit test.
GATE_RTL_OPT ?= -O0
GATE_NETLIST_OPT ?= -O0
GATE_NETLIST_FLAGS ?= --output-split 5000 --output-split-cfuncs 500

# Each seed starts the registers of both views from other random values. Most unit tests seed
# their own stimulus, which is then the same for every seed.
GATE_SEEDS ?= 1 2

GATE_DIR := $(BUILD_DIR)/gate
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
GATE_MACRO_MODELS := $(wildcard dv/gate/models/*.v)
GATE_LIBERTY = $(filter-out %_FAKE.lib,\
  $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*))

.PHONY: gate

gate: $(addprefix gate-,$(GATE_UNITS))

# Check one unit: reset from unknown state in Icarus, then its unit test on the netlist in
# Verilator against the same test on the RTL
gate-%: flow-home
	@unit=$*; module=$(GATE_$*_MODULE); dir=$(GATE_DIR)/$$unit; \
	netlist=$(or $(GATE_$*_NETLIST),$(UNITS_DIR)/results/asap7/$(GATE_$*_MODULE)/base/1_2_yosys.v); \
	test -n "$$module" || { echo "error: gate unit $$unit is not defined in dv/gate/gate.mk" >&2; exit 1; }; \
	mkdir -p $$dir; rm -f $$dir/*.failed; \
	if [ ! -f $$netlist ] && [ -n "$(GATE_$*_NETLIST)" ]; then \
	  echo "error: $$netlist is missing, run make synth" >&2; exit 1; \
	elif [ ! -f $$netlist ]; then \
	  echo "gate: no netlist of $$module, running make synth-units SYNTH_UNITS=$$module"; \
	  $(MAKE) --no-print-directory synth-units SYNTH_UNITS=$$module; \
	fi; \
	echo "gate: $$module netlist $$netlist"; \
	phase() { now=$$(date +%s); echo "gate: $$1 took $$(( now - mark )) s"; mark=$$now; }; \
	start=$$(date +%s); mark=$$start; \
	flatten() { \
	  echo "gate: flattening $$module onto the cell functions"; \
	  TMPDIR=/tmp GATE_LIBERTY="$(GATE_LIBERTY)" GATE_MACRO_MODELS="$(GATE_MACRO_MODELS)" \
	    GATE_NETLIST=$$netlist GATE_MODULE=$$module GATE_OUTPUT=$$dir/$$module.v GATE_WHOLE=$$1 \
	    yosys -q -l $$dir/yosys.log -c dv/gate/netlist.tcl || \
	    { tail -n 20 $$dir/yosys.log >&2; echo "gate: Yosys failed" >&2; exit 1; }; \
	  phase "flattening in Yosys"; \
	}; \
	reset_sources="$$netlist $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS)"; \
	if [ -n "$(GATE_$*_WHOLE)" ]; then flatten 1; reset_sources="$$dir/$$module.v $(GATE_MACRO_MODELS)"; fi; \
	dv/gate/reset_tb.py $$netlist $$module $$dir/tb_reset.v --data "$(GATE_$*_DATA)"; \
	iverilog -g2012 -o $$dir/reset.vvp -s tb_reset $$dir/tb_reset.v $$reset_sources \
	  > $$dir/reset_build.log 2>&1 || \
	  { tail -n 20 $$dir/reset_build.log >&2; echo "gate: Icarus build failed" >&2; exit 1; }; \
	vvp -n $$dir/reset.vvp | tee $$dir/reset.log; \
	phase "reset check in Icarus"; \
	grep -q "^gate reset: PASSED" $$dir/reset.log || { echo "gate: $$module FAILED the reset check" >&2; exit 1; }; \
	if [ -z "$(GATE_$*_TB)" ]; then echo "gate: $$module has no unit test on its netlist, reset check only"; exit 0; fi; \
	flatten 0; \
	for view in rtl gate; do \
	  if [ $$view = rtl ]; then sources="$(GATE_$*_RTL)"; \
	    flags="-CFLAGS $(or $(GATE_$*_RTL_OPT),$(GATE_RTL_OPT))"; \
	  else sources="$$dir/$$module.v $(GATE_MACRO_MODELS) $(GATE_$*_SOURCES)"; \
	    flags="-CFLAGS $(or $(GATE_$*_NETLIST_OPT),$(GATE_NETLIST_OPT)) $(GATE_NETLIST_FLAGS)"; fi; \
	  echo "gate: $(GATE_$*_TB) on the $$view of $$module, $$flags"; \
	  $(call verilate,$$dir/$$view,$(GATE_$*_TB),--binary --timing -Wno-fatal $$flags $$sources) \
	    > $$dir/$$view.build.log 2>&1 || \
	    { tail -n 20 $$dir/$$view.build.log >&2; echo "gate: $$view build failed" >&2; exit 1; }; \
	  phase "$$view build"; \
	done; \
	for seed in $(GATE_SEEDS); do \
	  for view in rtl gate; do \
	    log=$$dir/$$view.seed$$seed; \
	    if $$dir/$$view/V$(GATE_$*_TB) +verilator+rand+reset+2 +verilator+seed+$$seed > $$log.log 2>&1; then \
	      echo "gate: $$view run with seed $$seed passed"; \
	    else echo "gate: $$view run with seed $$seed FAILED"; touch $$dir/$$view.failed; fi; \
	    phase "$$view run"; \
	    grep -vE "^- |^\[[0-9]$(if $(GATE_$*_IGNORE),|$(GATE_$*_IGNORE))" $$log.log > $$log.cmp || true; \
	    tail -n 1 $$log.cmp; \
	  done; \
	  if [ -f $$dir/rtl.failed ]; then echo "gate: $(GATE_$*_TB) fails on the RTL" >&2; exit 1; fi; \
	  if [ -f $$dir/gate.failed ]; then echo "gate: $(GATE_$*_TB) fails on the netlist of $$module" >&2; exit 1; fi; \
	  if ! diff -q $$dir/rtl.seed$$seed.cmp $$dir/gate.seed$$seed.cmp > /dev/null; then \
	    diff $$dir/rtl.seed$$seed.cmp $$dir/gate.seed$$seed.cmp | head -n 20; \
	    echo "gate: $$module netlist and RTL runs with seed $$seed differ" >&2; exit 1; fi; \
	done; \
	echo "gate: $$module passed, netlist and RTL runs match, in $$(( $$(date +%s) - start )) s"
