# ol_update hardened

UNIT = ol_update
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
