# ol_ibuf hardened

UNIT = ol_ibuf
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
