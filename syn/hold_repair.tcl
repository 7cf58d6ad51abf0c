# HOLD REPAIR
# The stock repair after clock tree synthesis stops once its hold buffers reach a
# fifth of the cells. A unit laid out alone has a short clock tree, and its wide output
# buses need delay up to the neighbour's 300 ps tree, so the repair is repeated here
# without that limit, at most four times. A pass that hits its own limit ends with an
# error after its buffers are in, and the next pass starts from the larger count. Any
# hold left after four passes is failed by check_layout.py.
set margin $::env(HOLD_SLACK_MARGIN)
set setup_margin $::env(SETUP_SLACK_MARGIN)

# TIMESTAMP TOGGLES
# The stock repair before this file pads each SFD and transmit start toggle up to the
# core tree. Further passes here and after global routing padded one toggle again, and
# the slow corner then moved its timestamps by 205 ps against the bound of 150 ps. The
# nets of these paths are therefore left as the stock repair made them.
set stamp_nets {}
foreach capture [get_cells -quiet -hierarchical {*u_sfd_sync?dst_toggle_meta_r* *u_sync_start?dst_toggle_meta_r*}] {
  regexp {^(.*)[./]dst_toggle_meta_r} [get_full_name $capture] -> toggle
  set source [get_cells -quiet -hierarchical "${toggle}?src_toggle_r*"]
  foreach delay {min max} {
    foreach path_end [find_timing_paths -path_delay $delay -from $source -to $capture] {
      foreach point [get_property $path_end points] {
        foreach net [get_nets -quiet -of_objects [get_property $point pin]] {
          lappend stamp_nets [get_full_name $net]
        }
      }
    }
  }
}
if {[llength $stamp_nets] > 0} {
  set_dont_touch [get_nets [lsort -unique $stamp_nets]]
}
for {set pass 0} {$pass < 4 && [sta::worst_slack_cmd min] < [sta::time_ui_sta $margin]} {incr pass} {
  if {[catch {repair_timing -hold -hold_margin $margin -setup_margin $setup_margin \
      -max_buffer_percent 100} message]} {
    puts "hold repair pass $pass: $message"
    continue
  }
}
detailed_placement
check_placement -verbose
