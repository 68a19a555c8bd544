# ol_lpbuf hardened

UNIT = ol_lpbuf
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
