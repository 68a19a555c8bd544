# ol_sc_loop hardened

UNIT = ol_sc_loop
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
