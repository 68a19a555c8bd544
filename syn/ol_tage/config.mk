# ol_tage hardened

UNIT = ol_tage
export CORE_UTILIZATION = 30
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk

# Place the macros in columns away from the core edges
# The macro placer put them against two edges with 4 um channels between them, and global
# routing overflowed behind them. The script also saves the 12 minutes of the macro placer.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/$(UNIT)/macro_placement.tcl
