# ol_hist hardened

UNIT = ol_hist
export CORE_UTILIZATION = 30
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
