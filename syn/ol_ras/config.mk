# ol_ras hardened

UNIT = ol_ras
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
