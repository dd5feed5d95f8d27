# Floorplan hook: recovery and removal stay untimed before placement, because
# the reset net has a sink at every flop and no buffers until placement
# repairs it. This is a setting of the timer, not a constraint, so it never
# reaches the SDC that floorplan writes, and placement and every later stage
# time the reset.
set ::sta_recovery_removal_checks_enabled 0
