# Gate-level check of synthesized units

# Units
# Each unit of GATE_UNITS names its module, the unit testbench that drives it, the sources of
# that testbench with the unit's RTL left out, and the outputs that may stay unknown after reset.
# A unit without a testbench takes the reset check only.
GATE_UNITS ?= ittage hist ras ubtb predec sc_loop lpbuf ibuf ctl tage update backend_reg btb ftq pred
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
  tage_upd_rsp_o[132:90] tage_upd_rsp_o[177:135] tage_upd_rsp_o[222:180] tage_upd_rsp_o[267:225]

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

# The data outputs of ol_pred are the payloads of its valid outputs. The S1 read addresses and
# allocation are unknown in reset until the first clock edge. The flush fields below the valid bit
# of each override, and the stage checkpoint, are read only with an override. The filter mark of
# the indirect-table read is part of that read and qualified by its valid bit.
GATE_pred_MODULE := ol_pred
GATE_pred_DATA := ubtb_lookup_pc_o btb_rd_pc_o dir_rd_pc_o ftq_alloc_pred_o trace_s1_pc_o \
  trace_s1_next_o ovr_s3_o[100:0] ovr_s4_o[100:0] hist_stage_ckpt_o ubtb_s3_pc_o ubtb_s3_ctx_o \
  ubtb_s3_btb_hit_o ubtb_s3_set_o ubtb_s3_way_o ubtb_s3_desc_o ubtb_s3_dir_o btb_touch_set_o \
  btb_touch_way_o loop_rd_pc_o loop_s3_id_o loop_s3_pred_o sc_rd_pc_o itt_rd_filtered_o itt_rd_pc_o \
  itt_rd_ckpt_o itt_rd_ctx_o ras_s3_id_o ras_s3_op_o ras_s3_push_o ftq_s3_id_o ftq_s3_pred_o \
  ftq_final_id_o ftq_final_pred_o ftq_final_meta_o trace_final_ras_ptr_o trace_final_ras_top_o

# The data outputs of the back-end register stage are the payloads of its valid outputs
GATE_backend_reg_MODULE := ol_backend_reg
GATE_backend_reg_DATA := redir_o resolve_o commit_o

# The whole design takes the reset check only, on the netlist that gate-top runs, and for long
# enough to pass the reset sweep of 256 cycles. Its outputs to fetch, decode and the CSR port are
# payloads of their valid outputs, and a trace field is defined only with its valid bit.
GATE_bpu_MODULE := ol_bpu
GATE_bpu_DATA := fetch_req_o prefetch_o dec_o csr_rsp_o trace_o
GATE_bpu_CYCLES := 300

# Netlist of the whole design
# The top holds the glue of ol_bpu with one instance of each block's own netlist, so every block
# keeps its ports. By default the blocks are the units of make synth-units and the glue is
# elaborated from the RTL by Yosys, unmapped. GATE_TOP_NETLIST names a hierarchical netlist of the
# top from the layout flow instead, and GATE_TOP_BLOCK_NETLIST then gives the path of each block
# netlist with % for the block's module, for the blocks listed in GATE_TOP_UNITS.
GATE_TOP_UNITS ?= $(SYNTH_UNITS)
GATE_TOP_NETLIST ?=
GATE_TOP_BLOCK_NETLIST ?= $(UNITS_DIR)/results/asap7/%/base/1_2_yosys.v

# Harness cases, each test/program/seed[/+knob=value...], run on the netlist and on the RTL
GATE_TOP_CASES ?= random/callret_short/1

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
	netlist=$(UNITS_DIR)/results/asap7/$(GATE_$*_MODULE)/base/1_2_yosys.v; \
	test -n "$$module" || { echo "error: gate unit $$unit is not defined in dv/gate/gate.mk" >&2; exit 1; }; \
	mkdir -p $$dir; rm -f $$dir/*.failed; \
	if [ ! -f $$netlist ]; then \
	  echo "gate: no netlist of $$module, running make synth-units SYNTH_UNITS=$$module"; \
	  $(MAKE) --no-print-directory synth-units SYNTH_UNITS=$$module; \
	fi; \
	echo "gate: $$module netlist $$netlist"; \
	phase() { now=$$(date +%s); echo "gate: $$1 took $$(( now - mark )) s"; mark=$$now; }; \
	start=$$(date +%s); mark=$$start; \
	flatten() { \
	  echo "gate: flattening $$module onto the cell functions"; \
	  TMPDIR=/tmp GATE_LIBERTY="$(GATE_LIBERTY)" GATE_MACRO_MODELS="$(GATE_MACRO_MODELS)" \
	    GATE_NETLIST=$$netlist GATE_MODULE=$$module GATE_OUTPUT=$$dir/$$module.v \
	    yosys -q -l $$dir/yosys.log -c dv/gate/netlist.tcl || \
	    { tail -n 20 $$dir/yosys.log >&2; echo "gate: Yosys failed" >&2; exit 1; }; \
	  phase "flattening in Yosys"; \
	}; \
	dv/gate/reset_tb.py $$netlist $$module $$dir/tb_reset.v --data "$(GATE_$*_DATA)"; \
	iverilog -g2012 -o $$dir/reset.vvp -s tb_reset $$dir/tb_reset.v $$netlist $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) \
	  > $$dir/reset_build.log 2>&1 || \
	  { tail -n 20 $$dir/reset_build.log >&2; echo "gate: Icarus build failed" >&2; exit 1; }; \
	vvp -n $$dir/reset.vvp | tee $$dir/reset.log; \
	phase "reset check in Icarus"; \
	grep -q "^gate reset: PASSED" $$dir/reset.log || { echo "gate: $$module FAILED the reset check" >&2; exit 1; }; \
	if [ -z "$(GATE_$*_TB)" ]; then echo "gate: $$module has no unit test on its netlist, reset check only"; exit 0; fi; \
	flatten; \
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

GATE_TOP_DIR := $(GATE_DIR)/top
GATE_TOP_BLOCKS = $(foreach unit,$(GATE_TOP_UNITS),$(GATE_TOP_DIR)/$(unit).v)
GATE_TOP_SOURCES = $(GATE_TOP_DIR)/$(TOP).v $(GATE_TOP_BLOCKS) $(GATE_MACRO_MODELS)
GATE_TOP_CELL_SOURCES = $(GATE_TOP_DIR)/$(TOP).v $(GATE_MACRO_MODELS) $(GATE_CELL_MODELS) \
  $(foreach unit,$(GATE_TOP_UNITS),$(subst %,$(unit),$(GATE_TOP_BLOCK_NETLIST)))
GATE_TOP_GLUE = $(filter-out $(foreach unit,$(GATE_TOP_UNITS),%/$(unit).sv),$(shell cat $(FILELIST)))
GATE_TOP_PROGRAMS = $(sort $(foreach case,$(GATE_TOP_CASES),$(word 2,$(subst /, ,$(case)))))

.PHONY: gate-netlist gate-top gate-bpu

# Flatten each block onto the cell functions, then write the top around them
gate-netlist: $(FILELIST) flow-home
	@dir=$(GATE_TOP_DIR); mkdir -p $$dir; start=$$(date +%s); cells=0; \
	flatten() { \
	  TMPDIR=/tmp GATE_LIBERTY="$(GATE_LIBERTY)" GATE_MACRO_MODELS="$(GATE_MACRO_MODELS)" env "$$@" \
	    yosys -q -l $$dir/$$module.log -c dv/gate/netlist.tcl || \
	    { tail -n 20 $$dir/$$module.log >&2; echo "gate-netlist: Yosys failed on $$module" >&2; exit 1; }; \
	}; \
	for module in $(GATE_TOP_UNITS); do \
	  netlist=$(subst %,$$module,$(GATE_TOP_BLOCK_NETLIST)); \
	  if [ ! -f $$netlist ] && [ -z "$(GATE_TOP_NETLIST)" ]; then \
	    echo "gate-netlist: no netlist of $$module, running make synth-units SYNTH_UNITS=$$module"; \
	    $(MAKE) --no-print-directory synth-units SYNTH_UNITS=$$module; \
	  fi; \
	  test -f $$netlist || { echo "error: block netlist $$netlist is missing" >&2; exit 1; }; \
	  stat=$$(dirname $$netlist | sed 's|/results/|/reports/|')/synth_stat.txt; \
	  count=$$(awk '/ cells$$/ { print $$1; exit }' $$stat 2>/dev/null || true); \
	  cells=$$(( cells + $${count:-0} )); \
	  if [ $$dir/$$module.v -nt $$netlist ] && [ $$dir/$$module.v -nt dv/gate/netlist.tcl ]; then \
	    echo "gate-netlist: $$module ($${count:-unknown} cells) already flattened"; continue; \
	  fi; \
	  echo "gate-netlist: flattening $$module ($${count:-unknown} cells) from $$netlist"; \
	  flatten GATE_NETLIST=$$netlist GATE_MODULE=$$module GATE_OUTPUT=$$dir/$$module.v; \
	done; \
	module=$(TOP); \
	if [ -n "$(GATE_TOP_NETLIST)" ]; then \
	  test -f "$(GATE_TOP_NETLIST)" || { echo "error: $(GATE_TOP_NETLIST) is missing" >&2; exit 1; }; \
	  echo "gate-netlist: $(TOP) from $(GATE_TOP_NETLIST)"; \
	  flatten GATE_NETLIST=$(GATE_TOP_NETLIST) GATE_BLOCKS="$(GATE_TOP_BLOCKS)" GATE_MODULE=$(TOP) \
	    GATE_OUTPUT=$$dir/$(TOP).v; \
	else \
	  echo "gate-netlist: $(TOP) from its RTL glue"; \
	  flatten GATE_GLUE="$(GATE_TOP_GLUE)" GATE_BLOCKS="$(GATE_TOP_BLOCKS)" GATE_MODULE=$(TOP) \
	    GATE_OUTPUT=$$dir/$(TOP).v; \
	fi; \
	echo "gate-netlist: $(words $(GATE_TOP_UNITS)) blocks with $$cells cells under $(TOP) in $$(( $$(date +%s) - start )) s"

# Run the harness cases on the netlist and on the RTL
# Synthesis keeps no internal names, so the netlist harness leaves out the checkers that the RTL
# harness binds into ol_ftq, ol_lpbuf and ol_loop, and the units' own assertions are gone. It checks
# the ports and the trace port against the model as the RTL harness does, and both runs must pass
# and print the same verdict, statistics and model checks.
gate-top: gate-netlist $(HARNESS_BIN) $(call PROG_OUTPUTS,$(GATE_TOP_PROGRAMS))
	@dir=$(GATE_TOP_DIR); start=$$(date +%s); \
	echo "gate-top: building the harness on the netlist, log in $$dir/build.log"; \
	$(call verilate,$$dir/obj,tb_top,--cc --exe -Wno-fatal -CFLAGS $(GATE_NETLIST_OPT) \
	  $(GATE_NETLIST_FLAGS) -CFLAGS -DOL_NETLIST $(filter %_pkg.sv,$(shell cat $(FILELIST))) \
	  $(GATE_TOP_SOURCES) dv/tb/tb_top.sv $(abspath $(HARNESS_CPP)) $(HARNESS_MODEL_FLAGS) \
	  -CFLAGS -std=c++17 -CFLAGS -I$(abspath dv/tb) -CFLAGS -I$(abspath dv/model)) \
	  > $$dir/build.log 2>&1 || \
	  { tail -n 20 $$dir/build.log >&2; echo "gate-top: harness build failed" >&2; exit 1; }; \
	echo "gate-top: build took $$(( $$(date +%s) - start )) s"; \
	failed=0; index=0; \
	for spec in $(GATE_TOP_CASES); do \
	  index=$$(( index + 1 )); status=0; \
	  IFS=/ read -r test program seed extra <<< "$$spec"; \
	  for view in netlist rtl; do \
	    if [ $$view = rtl ]; then binary=$(HARNESS_BIN); else binary=$$dir/obj/Vtb_top; fi; \
	    log=$$dir/$$view-$$index.log; mark=$$(date +%s); \
	    echo "gate-top: $$test on $$program, seed $$seed $${extra//\// } on the $$view"; \
	    $$binary +test=$$test +program=$(PROG_BUILD)/$$program +seed=$$seed $${extra//\// } \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 || status=1; \
	    grep -E '^(PASS|FAIL) ' $$log || { echo "FAIL: no verdict, see $$log"; status=1; }; \
	    echo "gate-top: $$view run took $$(( $$(date +%s) - mark )) s"; \
	    grep -E '^(PASS|FAIL) |^perf: |^  model checks: ' $$log > $$log.cmp || true; \
	  done; \
	  if [ $$status -eq 0 ] && ! diff $$dir/rtl-$$index.log.cmp $$dir/netlist-$$index.log.cmp; then \
	    echo "gate-top: netlist and RTL runs of $$spec differ"; status=1; fi; \
	  failed=$$(( failed + status )); \
	done; \
	if [ $$failed -ne 0 ]; then echo "gate-top: $$failed of $$index cases FAILED, logs in $$dir" >&2; exit 1; fi; \
	echo "gate-top: $$index cases passed, netlist and RTL runs match, in $$(( $$(date +%s) - start )) s"

# Reset the whole netlist from unknown state in Icarus
# The blocks are read as the flow wrote them, on the platform's cell models. Flattened onto the
# cell functions, every register of a block is a process in the block's own scope, and Icarus's
# code generator looks up the target of each process among all nets of that scope, which did not
# finish in 7 minutes.
gate-bpu: gate-netlist
	@dir=$(GATE_TOP_DIR); start=$$(date +%s); \
	dv/gate/reset_tb.py $$dir/$(TOP).v $(TOP) $$dir/tb_reset.v --data "$(GATE_bpu_DATA)" \
	  --cycles $(GATE_bpu_CYCLES); \
	iverilog -g2012 -o $$dir/reset.vvp -s tb_reset $$dir/tb_reset.v $(GATE_TOP_CELL_SOURCES) \
	  > $$dir/reset_build.log 2>&1 || \
	  { tail -n 20 $$dir/reset_build.log >&2; echo "gate-bpu: Icarus build failed" >&2; exit 1; }; \
	echo "gate-bpu: Icarus build took $$(( $$(date +%s) - start )) s"; \
	vvp -n $$dir/reset.vvp | tee $$dir/reset.log; \
	echo "gate-bpu: Icarus build and run took $$(( $$(date +%s) - start )) s"; \
	grep -q "^gate reset: PASSED" $$dir/reset.log || { echo "gate-bpu: $(TOP) FAILED the reset check" >&2; exit 1; }
