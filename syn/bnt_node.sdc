# CLOCKS
# Times are in picoseconds, the unit of the ASAP7 libraries. The node has two ring
# ports (a_, b_). A MAC laid out alone has one port clock without a prefix, and the
# other units have the core clock only, so each port group is set where it exists.
set core_period 2604
set port_period 8000
set rx_ports {}
set tx_ports {}
foreach prefix {a_ b_ {}} {
  if {[llength [get_ports -quiet i_${prefix}rx_clk]] > 0} {
    lappend rx_ports $prefix
  }
  if {[llength [get_ports -quiet i_${prefix}tx_clk]] > 0} {
    lappend tx_ports $prefix
  }
}

create_clock -name core_clk -period $core_period [get_ports i_clk]
foreach prefix $rx_ports {
  create_clock -name ${prefix}rx_clk -period $port_period [get_ports i_${prefix}rx_clk]
}
foreach prefix $tx_ports {
  create_clock -name ${prefix}tx_clk -period $port_period [get_ports i_${prefix}tx_clk]
}

set setup_uncertainty 50
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]
set_clock_transition 20 [all_clocks]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# CORE PORTS
# The neighbours on the core clock are registered blocks of the same chip, and each
# side may spend 40 percent of the period on its own logic and wiring. Their clocks
# come from the same tree, so the minimum delays include an insertion delay of 300 ps
# on the far side. Without it, hold at the ports is checked against a launch with no
# clock tree at all. Setup takes no such credit.
set core_in_max [expr {0.4 * $core_period}]
set core_out_max [expr {0.4 * $core_period}]
set tree_latency 300
set in_min [expr {$tree_latency + 20}]
set out_min [expr {-($tree_latency + 20)}]

proc port_side {name} {
  set gmii {^[io]_(rx_clk|rx_rst_n|rxd|rx_dv|rx_er|tx_clk|tx_rst_n|txd|tx_en|tx_er)(\[|$)}
  return [expr {[string match {[io]_[ab]_*} $name] || [regexp $gmii $name]}]
}

proc core_side {ports} {
  set core {}
  foreach port $ports {
    if {![port_side [get_full_name $port]]} {
      lappend core $port
    }
  }
  return $core
}

set core_inputs [core_side [all_inputs -no_clocks]]
set core_outputs [core_side [all_outputs]]

set_input_delay -clock core_clk -max $core_in_max $core_inputs
set_input_delay -clock core_clk -min $in_min $core_inputs
set_output_delay -clock core_clk -max $core_out_max $core_outputs
set_output_delay -clock core_clk -min $out_min $core_outputs

# GMII PORTS
# The PHY holds receive data valid from 2.5 ns before to 0.5 ns after its clock edge,
# and the transmit side must give the PHY the same window. MII has slower clocks and
# fits the same budget. Port resets come from synchronizers on their own clocks.
set gmii_setup 2500
set gmii_hold 500
set reset_in_max [expr {0.4 * $port_period}]

foreach prefix $rx_ports {
  set rx_inputs [get_ports "i_${prefix}rxd* i_${prefix}rx_dv i_${prefix}rx_er"]
  set rx_reset [get_ports i_${prefix}rx_rst_n]

  set_input_delay -clock ${prefix}rx_clk -max [expr {$port_period - $gmii_setup}] $rx_inputs
  set_input_delay -clock ${prefix}rx_clk -min $gmii_hold $rx_inputs
  set_input_delay -clock ${prefix}rx_clk -max $reset_in_max $rx_reset
  set_input_delay -clock ${prefix}rx_clk -min $in_min $rx_reset
}

foreach prefix $tx_ports {
  set tx_reset [get_ports i_${prefix}tx_rst_n]
  set tx_outputs [get_ports "o_${prefix}txd* o_${prefix}tx_en o_${prefix}tx_er"]

  set_input_delay -clock ${prefix}tx_clk -max $reset_in_max $tx_reset
  set_input_delay -clock ${prefix}tx_clk -min $in_min $tx_reset
  set_output_delay -clock ${prefix}tx_clk -max $gmii_setup $tx_outputs
  set_output_delay -clock ${prefix}tx_clk -min [expr {-$gmii_hold}] $tx_outputs
}

# LINK STATUS
# The link inputs come from the PHY with no clock and go straight into the first stage
# of a two-flop synchronizer in the core. They get a zero port delay on the core clock,
# and the crossing limit below replaces the clocked check.
set link_inputs [get_ports -quiet {i_a_link_up i_b_link_up}]
if {[llength $link_inputs] > 0} {
  set_input_delay -clock core_clk -max 0 $link_inputs
  set_input_delay -clock core_clk -min 0 $link_inputs
}

# CROSSINGS
# The port clocks are asynchronous to the core clock, and every crossing is between
# the core and one port. Each one ends in a first synchronizer stage (meta_r) or starts
# at the storage of a crossing FIFO. Those paths alone are held to one destination
# period without clock latency, except the timestamp toggles below. Nothing else
# between the clocks is cut, so a crossing that bypasses the wrappers still fails
# timing. The synchronizer flops are picked per capturing clock, so that the reset of
# their own domain stays a clocked path.
proc sync_flops {clocks} {
  set flops {}
  foreach flop [all_registers -clock $clocks -cells] {
    if {[string match *meta_r* [get_full_name $flop]]} {
      lappend flops $flop
    }
  }
  return $flops
}

# First stages of the SFD and transmit start toggles, and the most that their clock
# trees and wires may move a timestamp either way (specification, Ingress timestamp
# error)
proc stamp_flop {flop} {
  return [regexp {u_(sfd_sync|sync_start)[./]dst_toggle_meta_r} [get_full_name $flop]]
}
set stamp_shift 150

# A MAC laid out alone names its FIFO storage without the instance prefix of the node.
set mac_scope [expr {[llength [get_ports -quiet i_a_rx_clk]] > 0 ? {*u_rx_mac_*} : {}}]
set port_clocks [get_clocks -quiet {*rx_clk *tx_clk}]

if {[llength $port_clocks] > 0} {
  set core_clock [get_clocks core_clk]
  set core_sync_flops {}
  set stamp_flops {}
  foreach flop [sync_flops $core_clock] {
    if {[stamp_flop $flop]} {
      lappend stamp_flops $flop
    } else {
      lappend core_sync_flops $flop
    }
  }
  set port_sync_flops [sync_flops $port_clocks]
  set rx_storage [get_cells -quiet -hierarchical ${mac_scope}u_word_fifo?mem_r*]
  set tx_storage [get_cells -quiet -hierarchical [string map {rx_mac tx_mac} $mac_scope]u_fifo?mem_r*]

  # Gray pointers, toggles and handshake levels into the core
  if {[llength $core_sync_flops] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $port_clocks -to $core_sync_flops
    # Hold between unrelated clocks has no meaning, and a synchronizer absorbs an early change
    set_false_path -hold -from $port_clocks -to $core_sync_flops
  }

  # The timestamp compensation takes the SFD and start toggles to leave the port clock
  # pin and to be sampled at the core clock pin. Launch latency plus data delay less
  # capture latency moves every timestamp of the port, so these paths keep the clock
  # latency and are held to within stamp_shift either way. They are timed for hold as
  # well, so that layout pads a toggle that the core tree outruns. The clock
  # uncertainty is added back to the limits because jitter does not move the mean.
  if {[llength $stamp_flops] > 0} {
    set_max_delay [expr {$stamp_shift + $setup_uncertainty}] -from $port_clocks -to $stamp_flops
    set_min_delay [expr {-($stamp_shift + $hold_uncertainty)}] -from $port_clocks -to $stamp_flops
  }

  # The same kinds of signal into the port domains, and the quasi-static port settings
  if {[llength $port_sync_flops] > 0} {
    set_max_delay $port_period -ignore_clock_latency -from $core_clock -to $port_sync_flops
    set_false_path -hold -from $core_clock -to $port_sync_flops
  }

  # Receive FIFO words are read in the core only after their pointer has passed the
  # synchronizer, several core cycles after they were written
  if {[llength $rx_storage] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $rx_storage -to $core_clock
    set_false_path -hold -from $rx_storage -to $core_clock
  }

  # Same for transmit FIFO words read in the port domain
  if {[llength $tx_storage] > 0} {
    set_max_delay $port_period -ignore_clock_latency -from $tx_storage -to [get_clocks *tx_clk]
    set_false_path -hold -from $tx_storage -to [get_clocks *tx_clk]
  }

  # Asynchronous link inputs into the first synchronizer stage, with no clock to hold against
  if {[llength $link_inputs] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $link_inputs -to $core_sync_flops
    set_false_path -hold -from $link_inputs -to $core_sync_flops
  }
}
