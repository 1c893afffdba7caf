# A block whose inputs go straight into registers needs delay on each of those paths to cover
# the clock tree's insertion delay, because its input delays are timed from an ideal clock.
# The flow's own hold repair stops at a buffer count of 20% of the instances, which such a
# block exceeds, so hold is repaired once more here with a larger budget.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
estimate_parasitics -placement
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
