# Hardened unit of the top layout
# A unit's own config.mk sets UNIT and its floorplan, then includes this file.

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))flow.mk

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = ol_bpu_$(UNIT)
export SDC_FILE = $(SYN_DIR)/$(UNIT)/constraint.sdc

# Keep M6 and M7 for the top
# The top lays its power stripes on M6 and routes across the block on M6 and M7, so the block
# routes on M2 to M5 and brings its power grid out on M5. Pins sit on M4 and M5 only, because
# pins on M2 and M3 left hundreds of end-of-line violations beside the cell rails in ol_ittage.
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M5
export IO_PLACER_H = M4
export IO_PLACER_V = M5
export PDN_TCL = $(SYN_DIR)/unit_pdn.tcl

# Floorplan defaults
export CORE_UTILIZATION ?= 40
