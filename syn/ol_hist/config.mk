# ol_hist hardened

UNIT = ol_hist
export CORE_UTILIZATION = 30
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk

# Repair only the worst 5% of the failing setup endpoints
# The paths from flush_i fail their budgets before placement by more than resizing can recover,
# and repairing all of about 1,045 failing endpoints held clock tree synthesis for more than
# 80 minutes. The report still gives every slack.
export TNS_END_PERCENT = 5
