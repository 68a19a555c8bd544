# Olifants-BPU on the ASAP7 reference flow

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))flow.mk

export DESIGN_NAME ?= ol_bpu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Floorplan
# A block with macros gets a sparser core, so that its macros fit inside with their halos.
MACRO_BLOCKS = ol_bpu ol_btb ol_tage ol_hist
export CORE_UTILIZATION ?= $(if $(filter $(DESIGN_NAME),$(MACRO_BLOCKS)),25,40)

# Pins on two layers each way
# A unit synthesized alone has thousands of ports (ol_pred has about 2,700), more than one layer
# each way holds along the edge of its core.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hardened units of the top layout
# ol_backend_reg (about 800 cells, no macros) stays flat in the top with the clock gates and the
# glue logic. It registers the back-end ports of ol_bpu and fans out to four units, so as a block
# it would add a boundary on both sides of one register stage.
# With HARDENED_UNITS set, the whole design is laid out with each listed unit as a block, built
# first from syn/<unit>/config.mk. The flow's block rule expects a <unit>_typ.lib that the block
# abstract does not write when corners are defined, so the pnr target links it to the WC model,
# and the corner lists below name the WC and BC models explicitly.
ifeq ($(DESIGN_NAME),ol_bpu)
  ifneq ($(HARDENED_UNITS),)
    BLOCKS = $(HARDENED_UNITS)

    # Leave out the RTL of every block
    # Slang cannot black-box a module with type parameters, which every unit that takes a request
    # or response struct has. Without its source, an instance binds to the block's Liberty cell,
    # and the parameters that ol_bpu passes to it are ignored with a warning.
    export VERILOG_FILES := $(filter-out $(foreach unit,$(BLOCKS),%/$(unit).sv),$(VERILOG_FILES))
    BLOCK_RESULTS = $(foreach unit,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(unit)/$(FLOW_VARIANT)/$(unit))
    export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS) $(addsuffix _WC.lib,$(BLOCK_RESULTS))
    export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS) $(addsuffix _BC.lib,$(BLOCK_RESULTS))
    export GDS_ALLOW_EMPTY = fake.*

    # Pack the blocks
    # The utilization counts the area of every block, and the top holds little logic besides
    # them, so the 25% of a flat macro design would spread the blocks over four times their
    # area and lengthen every path between them.
    export CORE_UTILIZATION = 55

    # Route over the blocks on M6 and M7
    # Each block routes on M2 to M5 and takes its power from the M6 stripes of the top, so
    # the top places its macro halo and power grid from the platform's block strategy.
    export MACRO_PLACE_HALO = 4 4
    export MACRO_PLACEMENT_TCL = $(SYN_DIR)/top_macro_placement.tcl

    # Place without timing
    # The timing-driven global placement of the top stopped on an internal logger error of
    # OpenROAD while it rebuffered an output of ol_pred, after it had inserted 54,878 buffers on
    # the long nets between the blocks.
    export GPL_TIMING_DRIVEN = 0
  endif
endif
