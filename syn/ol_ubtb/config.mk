# ol_ubtb hardened

UNIT = ol_ubtb
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
