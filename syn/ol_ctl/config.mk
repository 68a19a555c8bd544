# ol_ctl hardened

UNIT = ol_ctl
export CORE_UTILIZATION = 40
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
