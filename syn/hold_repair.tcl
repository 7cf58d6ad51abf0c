# HOLD REPAIR
# The stock repair after clock tree synthesis stops once its hold buffers reach a
# fifth of the cells. A unit laid out alone has a short clock tree, and its wide output
# buses need delay up to the neighbour's 300 ps tree, so the repair is repeated here
# without that limit, at most four times.
set margin $::env(HOLD_SLACK_MARGIN)
for {set pass 0} {$pass < 4 && [sta::worst_slack_cmd min] < [sta::time_ui_sta $margin]} {incr pass} {
  repair_timing -hold -hold_margin $margin -max_buffer_percent 100
}
detailed_placement
check_placement -verbose
