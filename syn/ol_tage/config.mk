# ol_tage hardened

UNIT = ol_tage
export CORE_UTILIZATION = 25
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk
