# CLOCKS
# Times are in picoseconds, the unit of the ASAP7 libraries. The units that are laid
# out alone have no ring ports, so those groups are set only where the top has them.
set core_period 2604
set port_period 8000
set ring_ports {}
foreach port {a b} {
  if {[llength [get_ports -quiet i_${port}_rx_clk]] > 0} {
    lappend ring_ports $port
  }
}

create_clock -name core_clk -period $core_period [get_ports i_clk]
foreach port $ring_ports {
  create_clock -name ${port}_rx_clk -period $port_period [get_ports i_${port}_rx_clk]
  create_clock -name ${port}_tx_clk -period $port_period [get_ports i_${port}_tx_clk]
}

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]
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

proc core_side {ports} {
  set core {}
  foreach port $ports {
    if {![string match {[io]_[ab]_*} [get_full_name $port]]} {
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

foreach port $ring_ports {
  set rx_inputs [get_ports "i_${port}_rxd* i_${port}_rx_dv i_${port}_rx_er"]
  set rx_reset [get_ports i_${port}_rx_rst_n]
  set tx_reset [get_ports i_${port}_tx_rst_n]
  set tx_outputs [get_ports "o_${port}_txd* o_${port}_tx_en o_${port}_tx_er"]

  set_input_delay -clock ${port}_rx_clk -max [expr {$port_period - $gmii_setup}] $rx_inputs
  set_input_delay -clock ${port}_rx_clk -min $gmii_hold $rx_inputs
  set_input_delay -clock ${port}_rx_clk -max $reset_in_max $rx_reset
  set_input_delay -clock ${port}_rx_clk -min $in_min $rx_reset
  set_input_delay -clock ${port}_tx_clk -max $reset_in_max $tx_reset
  set_input_delay -clock ${port}_tx_clk -min $in_min $tx_reset

  set_output_delay -clock ${port}_tx_clk -max $gmii_setup $tx_outputs
  set_output_delay -clock ${port}_tx_clk -min [expr {-$gmii_hold}] $tx_outputs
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
# period without clock latency. Nothing else between the clocks is cut, so a crossing
# that bypasses the wrappers still fails timing. The synchronizer flops are picked per
# capturing clock, so that the reset of their own domain stays a clocked path.
proc sync_flops {clocks} {
  set flops {}
  foreach flop [all_registers -clock $clocks -cells] {
    if {[string match *meta_r* [get_full_name $flop]]} {
      lappend flops $flop
    }
  }
  return $flops
}

if {[llength $ring_ports] > 0} {
  set core_clock [get_clocks core_clk]
  set port_clocks [get_clocks {*_rx_clk *_tx_clk}]
  set core_sync_flops [sync_flops $core_clock]
  set port_sync_flops [sync_flops $port_clocks]
  set rx_storage [get_cells -hierarchical *u_rx_mac_*u_word_fifo?mem_r*]
  set tx_storage [get_cells -hierarchical *u_tx_mac_*u_fifo?mem_r*]

  # Gray pointers, toggles and handshake levels into the core
  set_max_delay $core_period -ignore_clock_latency -from $port_clocks -to $core_sync_flops
  # The same kinds of signal into the port domains, and the quasi-static port settings
  set_max_delay $port_period -ignore_clock_latency -from $core_clock -to $port_sync_flops
  # Receive FIFO words are read in the core only after their pointer has passed the synchronizer
  set_max_delay $core_period -ignore_clock_latency -from $rx_storage -to $core_clock
  # Transmit FIFO words are read in the port domain only after their pointer has passed the synchronizer
  set_max_delay $port_period -ignore_clock_latency -from $tx_storage -to $port_clocks
  # Asynchronous link inputs into the first synchronizer stage
  set_max_delay $core_period -ignore_clock_latency -from $link_inputs -to $core_sync_flops

  # Hold between unrelated clocks has no meaning, and a synchronizer absorbs an early change
  set_false_path -hold -from $port_clocks -to $core_sync_flops
  # Same reason, crossings into the port domains
  set_false_path -hold -from $core_clock -to $port_sync_flops
  # A FIFO word is read several destination cycles after it was written
  set_false_path -hold -from $rx_storage -to $core_clock
  # Same reason, transmit FIFO words
  set_false_path -hold -from $tx_storage -to $port_clocks
  # The link inputs have no clock to hold against
  set_false_path -hold -from $link_inputs -to $core_sync_flops
}
