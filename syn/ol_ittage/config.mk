# ol_ittage hardened

UNIT = ol_ittage
export CORE_UTILIZATION = 30
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
