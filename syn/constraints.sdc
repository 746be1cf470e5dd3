set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk_i]

# Every port is launched or captured by a flop on the rising edge of clk_i outside the hub or
# unit. A maximum input delay is the clock-to-output and wire delay of the driving flop, and the
# minimum is its shortest clock-to-output with no wire. A maximum output delay is the wire
# delay plus the setup time of the receiving flop, and the minimum is minus its hold time,
# with no wire delay credited.
#
# The flops that drive the inputs hang on the same clock tree as the hub's own, so their edge
# arrives after clk_i about as late as the hub's sinks see it, not at the ideal edge. Input
# delays are therefore taken from a virtual clock whose source latency spans the hub's sinks
# at both corners. The early latency is the earliest sink at the fast corner (123 ps) and the
# late one the latest sink at the slow corner (339 ps). Setup launches on the late edge, so it
# stays more pessimistic than the ideal edge, and hold on the early one, which is still no
# later than any flop of the hub sees at either corner. Against the ideal edge, hold repair
# delays every input past the latest capturing flop.
#
# Outputs stay on the ideal clk. A late capture edge would have to be checked against the
# unit's own launch, and a unit laid out alone has a far shorter tree than it sees in the hub,
# so hold repair would delay every output for a skew the hub does not have. Output hold is
# therefore optimistic by up to the hub's sink skew (60 ps at BC, 112 ps at WC), which the
# layout of the whole hub checks.
create_clock -name port_clk -period $clock_period
set_clock_latency -source -early 120 [get_clocks port_clk]
set_clock_latency -source -late 340 [get_clocks port_clk]

proc input_delays { ports max min } {
  set_input_delay -max $max -clock port_clk [get_ports $ports]
  set_input_delay -min $min -clock port_clk [get_ports $ports]
}
proc output_delays { ports max min } {
  set_output_delay -max $max -clock clk [get_ports $ports]
  set_output_delay -min $min -clock clk [get_ports $ports]
}

# A unit laid out alone (DDB_TOP) has only internal signals at its ports, which are given a
# fifth of the cycle on each side, as before they reach the unit in the hub. Its rst_ni is the
# synchronizer's output, so it is timed like any other input, with recovery and removal at
# every asynchronously reset flop.
set design [current_design]
if { $design != "ddb_hub" } {
  input_delays [delete_from_list [all_inputs] [get_ports clk_i]] [expr {0.2 * $clock_period}] 40
  output_delays [all_outputs] [expr {0.2 * $clock_period}] -20
} else {
  # AXI4 arrival slave, registered in the interconnect's register slice beside the hub
  input_delays [get_ports -filter "direction == input" s_axi_*] 600 40
  output_delays [get_ports -filter "direction == output" s_axi_*] 600 -20

  # The AXI4-Lite slave is driven by the peripheral bridge, which is placed away from the hub
  # without a register slice on this side, so its route takes more of the cycle.
  input_delays [get_ports -filter "direction == input" cfg_*] 1000 40
  output_delays [get_ports -filter "direction == output" cfg_*] 1000 -20

  # wake lines and interrupt, captured by the cores' wait logic and the interrupt controller
  # across the chiplet
  output_delays {wake_o* irq_o} 1200 -20

  # PHY transmit and receive of each port, registered in that port's die-to-die adapter at the
  # die edge. The beats are 32-bit slices of the packed port arrays.
  foreach port {0 1 2 3 4 5} {
    set transmit [list "phy_tx_valid_o\[$port\]"]
    set receive [list "phy_rx_valid_i\[$port\]"]
    for {set bit [expr {32 * $port}]} {$bit < 32 * ($port + 1)} {incr bit} {
      lappend transmit "phy_tx_data_o\[$bit\]"
      lappend receive "phy_rx_data_i\[$bit\]"
    }
    output_delays $transmit 700 -20
    input_delays $receive 700 40
  }

  # link-up and PHY-ready, from the adapters' state flops
  input_delays {phy_link_up_i* phy_tx_ready_i*} 700 40
  input_delays rst_ni 600 40
}

# The hub's reset is asserted asynchronously and released through ddb_reset_sync, whose last
# flop drives every other unit, so the port itself carries no timed path.
if { $design in {ddb_hub ddb_reset_sync} } {
  set_false_path -from [get_ports rst_ni]
}
