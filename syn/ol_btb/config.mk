# ol_btb hardened

UNIT = ol_btb
export CORE_UTILIZATION = 25
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
