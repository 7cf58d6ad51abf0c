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

# TIMESTAMP CROSSINGS
# Launch clock latency plus data delay less capture clock latency, the earliest and the
# latest, of each SFD and transmit start toggle into its first synchronizer stage. A
# layout without these toggles writes the sections empty.
proc stamp_shift {corner delay source capture} {
  if {[llength $source] != 1} {
    return "none"
  }
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -from $source -to $capture]
  if {[llength $path_ends] != 1} {
    return "none"
  }
  set path_end [lindex $path_ends 0]
  set shift [expr {[$path_end data_arrival_time] - [$path_end target_clk_delay]}]
  return [format "%.1f" [sta::time_sta_ui $shift]]
}

set stamp_captures [get_cells -quiet -hierarchical {*u_sfd_sync?dst_toggle_meta_r* *u_sync_start?dst_toggle_meta_r*}]
foreach corner $::env(CORNERS) {
  puts $corner_report "==== TIMESTAMP SHIFT $corner"
  foreach capture $stamp_captures {
    regexp {^(.*)[./]dst_toggle_meta_r} [get_full_name $capture] -> toggle
    set source [get_cells -quiet -hierarchical "${toggle}?src_toggle_r*"]
    set early [stamp_shift $corner min $source $capture]
    set late [stamp_shift $corner max $source $capture]
    puts $corner_report "$toggle $early $late"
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
