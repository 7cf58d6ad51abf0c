# Hook after clock tree synthesis. The stock repair stops once its hold buffers reach a
# fifth of the cells. A unit laid out alone has a short clock tree, and its wide output
# buses need delay up to the neighbour's 300 ps tree, so the limit is lifted here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 500 -verbose
detailed_placement
check_placement -verbose
