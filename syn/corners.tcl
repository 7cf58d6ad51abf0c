set corner_report [open $::env(REPORTS_DIR)/corners.rpt w]

proc worst_slack {corner delay {to {}}} {
  set options [list -path_delay $delay -corner $corner -group_path_count 1]
  if {$to ne {}} {
    lappend options -to $to
  }
  set worst {}
  foreach path_end [find_timing_paths {*}$options] {
    set slack [get_property $path_end slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq {}} {
    return "none"
  }
  return [format "%.1f" $worst]
}

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $corner_report "==== CORNER $corner"
  puts $corner_report "setup [worst_slack $corner max]"
  puts $corner_report "hold [worst_slack $corner min]"
}

# GMII TRANSMIT PINS
set tx_outputs [get_ports -quiet {o_txd* o_tx_en o_tx_er o_?_txd* o_?_tx_en o_?_tx_er}]
if {[llength $tx_outputs] > 0} {
  foreach corner $::env(CORNERS) {
    puts $corner_report "==== GMII HOLD $corner"
    puts $corner_report "hold [worst_slack $corner min $tx_outputs]"
  }
}

# ROUTING
# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $corner_report "==== ROUTING"
puts $corner_report "unrouted $unrouted"

close $corner_report
