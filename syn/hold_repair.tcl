# HOLD REPAIR
# The stock repair after clock tree synthesis stops once its hold buffers reach a
# fifth of the cells. A unit laid out alone has a short clock tree, and its wide output
# buses need delay up to the neighbour's 300 ps tree, so the repair is repeated here
# without that limit, at most four times. A pass that hits its own limit ends with an
# error after its buffers are in, and the next pass starts from the larger count. Any
# hold left after four passes is failed by check_layout.py.
set margin $::env(HOLD_SLACK_MARGIN)
for {set pass 0} {$pass < 4 && [sta::worst_slack_cmd min] < [sta::time_ui_sta $margin]} {incr pass} {
  if {[catch {repair_timing -hold -hold_margin $margin -max_buffer_percent 100} message]} {
    puts "hold repair pass $pass: $message"
    continue
  }
}
detailed_placement
check_placement -verbose
