# ol_pred hardened

UNIT = ol_pred
export CORE_UTILIZATION = 35
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../unit.mk

# Repair only the worst 5% of the failing setup endpoints
# Paths from the ports of this unit fail their budgets before placement by more than resizing can
# recover, and repairing all 3,128 failing endpoints took 40 minutes over floorplan, clock tree
# synthesis and global routing without moving the worst slack. The report still gives every slack.
export TNS_END_PERCENT = 5
