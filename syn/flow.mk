# Olifants-BPU settings shared by every flow run

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR ?= $(abspath $(SYN_DIR)/..)

# Design and sources
# The RAM, register file and clock gate wrappers of the file list are swapped for the ASAP7
# versions in syn/asap7, which instantiate the platform macros and gating cell.
export PLATFORM = asap7
RTL_FILELIST ?= $(PROJECT_DIR)/rtl/ol_bpu.f
RTL_FILES := $(addprefix $(PROJECT_DIR)/,$(shell grep -v -E '^\s*(//|#|$$)' $(RTL_FILELIST)))
MAPPED_WRAPPERS := $(wildcard $(SYN_DIR)/asap7/*.sv)
export VERILOG_FILES = $(foreach file,$(RTL_FILES),\
  $(or $(filter %/$(notdir $(file)),$(MAPPED_WRAPPERS)),$(file)))

# Synthesis
# FSM extraction is skipped because it enumerates the transitions of wide state registers
# (ol_predec) for more than half an hour, and the encodings are the designers' choice. Yosys's
# own generic ABC pass is skipped because the flow maps with ABC afterwards, and without the
# extra pass ol_tage and ol_ctl came out 2% smaller (7,683 and 12,988 cells against 7,868 and
# 13,291) with their worst paths within 50 ps.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm

# Run Yosys on one thread
# The threaded OPT_CLEAN pass of this Yosys stopped the synthesis of the whole design with a
# segmentation fault in one run and spun for more than 9 minutes without finishing in another.
# Its threaded ABC pass also makes the netlist depend on the order in which the threads finish,
# while the block budgets need each layout to start from the netlist that they timed.
export YOSYS_MAX_THREADS = 1

# Memory limit
# The flow's default of 4,096 bits holds. Every larger array sits behind ol_sram_sp or ol_regfile,
# and the flop arrays stay below it (the largest, in ol_ibuf, has 3,904 bits).

# Adders
# Adders are left to ABC instead of the platform's full-adder cells, whose ripple chains cost the
# worst port paths of ol_tage and ol_ctl 366 ps and 326 ps at the WC corner.
export ADDER_MAP_FILE =

# Macros
MACROS = fakeram_256x64 fakeram7_256x32 fakeram7_256x34 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
MACRO_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold with a margin
# Every layout, block or top, repairs hold to 20 ps, because the repair before routing works on
# estimated parasitics. The ol_ittage trial layout left -4.8 ps of hold slack at WC without it.
export HOLD_SLACK_MARGIN = 20

# Floorplan and placement
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
