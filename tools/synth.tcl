proc words {name} {
  return [regexp -all -inline {\S+} $::env($name)]
}

proc list_sources {lists} {
  set sources {}
  foreach list $lists {
    set channel [open $list r]
    foreach line [split [read $channel] "\n"] {
      set line [string trim [regsub {//.*$|#.*$} $line ""]]
      if {$line ne ""} {
        lappend sources $line
      }
    }
    close $channel
  }
  return $sources
}

proc append_report {target title source} {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  file delete $source
  set channel [open $target a]
  puts $channel "==== $title"
  puts -nonewline $channel $text
  puts $channel ""
  close $channel
}

# SETTINGS
# Every setting comes from synth.mk through the environment.
set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
file mkdir $out
foreach report {timing.rpt area.rpt} {
  file delete $out/$report
}

# LIBRARIES
# Cell libraries come first, because the first Liberty file sets the time unit.
set_thread_count $env(SYNTH_THREADS)
read_liberty -dont_use [words SYNTH_DONT_USE] {*}[words SYNTH_CELL_LIBS] {*}[words SYNTH_MACRO_LIBS]
read_lef {*}[words SYNTH_LEFS]

# DESIGN
set_design_rules -same_polarity
set parameters {}
if {[info exists env(SYNTH_PARAMS)]} {
  foreach parameter [words SYNTH_PARAMS] {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $top {*}$parameters {*}[list_sources [words SYNTH_FILE_LISTS]]
read_sdc $env(SYNTH_SDC)

# RESET NETS
# The reset ports reach thousands of registers with no buffer tree before placement,
# so their paths here would be timed through one unbuffered net. Synthesis times the
# data paths only. Layout reads the SDC without this exception and times the reset
# nets once they are buffered.
set reset_ports [get_ports -quiet *rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# TIMESTAMP CROSSINGS
# The SDC bounds the SFD and transmit start toggles with the latency of both clock
# trees, which synthesis does not have. With ideal clocks the bound sees only the flop
# and its reset gate, and it would only move the rest of the netlist, so synthesis
# holds these paths to one core period without latency, as it does the other
# crossings. Layout reads the SDC alone and times the bound.
set stamp_flops [get_cells -quiet -hierarchical {*u_sfd_sync?dst_toggle_meta_r* *u_sync_start?dst_toggle_meta_r*}]
set port_clocks [get_clocks -quiet {*rx_clk *tx_clk}]
if {[llength $stamp_flops] > 0 && [llength $port_clocks] > 0} {
  set core_period [get_property [get_clocks core_clk] period]
  set_max_delay $core_period -ignore_clock_latency -reset_path -from $port_clocks -to $stamp_flops
}

# The stages guide the equivalence check of the layout.
if {$env(SYNTH_STAGES) ne ""} {
  synthesize -effort $env(SYNTH_EFFORT) -stages $env(SYNTH_STAGES)
} else {
  synthesize -effort $env(SYNTH_EFFORT)
}
write_netlist $out/$top.v

# TIMING
report_results > $out/part.rpt
append_report $out/timing.rpt "SUMMARY" $out/part.rpt
foreach clock [words SYNTH_CLOCKS] {
  report_checks -to [get_clocks $clock] -path_count 1 > $out/part.rpt
  append_report $out/timing.rpt "CLOCK $clock" $out/part.rpt
}
report_checks -path_count 1000 -format end -slack_max 0 > $out/part.rpt
append_report $out/timing.rpt "FAILING ENDPOINTS" $out/part.rpt
report_checks -path_count 10 > $out/part.rpt
append_report $out/timing.rpt "WORST PATHS" $out/part.rpt

# AREA
report_design_area > $out/part.rpt
append_report $out/area.rpt "DESIGN AREA" $out/part.rpt
report_cell_usage -flat > $out/part.rpt
append_report $out/area.rpt "CELL USAGE" $out/part.rpt
