# ol_ftq hardened

UNIT = ol_ftq
export CORE_UTILIZATION = 30
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
