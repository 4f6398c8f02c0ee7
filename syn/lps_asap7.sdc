# =============================================================================
# lps_asap7.sdc : Lipsia-SCH timing constraints for ASAP7
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------

set clk_period      2083
set pclk_period     2000
set port_share      0.3
set port_hold       32
set has_pclk        [expr {[llength [get_ports -quiet pclk]] > 0}]
set layout          [expr {[info exists ::env(LPS_PORT_REFERENCE)] && $::env(LPS_PORT_REFERENCE) == 1}]
set clock_ports     [get_ports -quiet {clk pclk}]
set core_reset      [get_ports -quiet rst_n]
set apb_reset       [get_ports -quiet presetn]
set apb_inputs      [get_ports -quiet {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_outputs     [get_ports -quiet {prdata* pready pslverr irq}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# The block is signed off with pclk at 500 MHz, faster than clk, so that
# every APB rate up to that one is covered.
if {$has_pclk} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_uncertainty 50 [get_clocks pclk]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The grant and accept slice is registered at both ends and has about 30,000
# ports. Its ports are left without delays, because OpenSTA 3.1 did not finish
# a timing update within five minutes with delays on all of them.
set slice [expr {[llength [get_ports -quiet req_ahead_in*]] > 0}]

# At layout (LPS_PORT_REFERENCE set) the port delays are taken from the clock
# arrival at one flop of the design. The units on the other side of a port
# share the clock tree, so a port delay from the ideal edge would leave every
# input short of the whole insertion delay for hold.
proc port_reference {clock} {
  if {!$::layout} {
    return {}
  }
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    if {![get_property [get_cells -of_objects $pin] is_macro]} {
      return [list -reference_pin $pin]
    }
  }

  # A design without flops on the clock (lps_credit in IQ configurations)
  # has no clock tree, so its ports keep the ideal edge.
  return {}
}

proc port_delays {clock period inputs outputs} {
  set reference [port_reference $clock]
  set delay     [expr {$::port_share * $period}]
  if {[llength $inputs] > 0} {
    set_input_delay  -max $delay        -clock $clock {*}$reference $inputs
    set_input_delay  -min $::port_hold  -clock $clock {*}$reference $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $delay        -clock $clock {*}$reference $outputs
    set_output_delay -min $::port_hold  -clock $clock {*}$reference $outputs
  }
}

if {!$slice} {
  # core ports are every port that is not a clock, a reset or on the APB
  set other_ports [concat $clock_ports $core_reset $apb_reset $apb_inputs $apb_outputs]
  set other_names [lmap port $other_ports {get_full_name $port}]
  set core_inputs  [lmap port [all_inputs] {
    if {[get_full_name $port] in $other_names} continue
    set port
  }]
  set core_outputs [lmap port [all_outputs] {
    if {[get_full_name $port] in $other_names} continue
    set port
  }]

  # Every port is driven or captured by a flop of a neighbouring unit on the
  # same clock tree, so its minimum delay is the smallest clock-to-Q of the
  # flops the flow maps to. In the RVT libraries that is DFFHQNx1_ASAP7_75t_R
  # (CLK to QN) with 68.9 ps at SS (WC) and 32.2 ps at FF (BC). OpenSTA takes
  # one port delay for all corners, so the BC figure is used at both.
  port_delays clk $clk_period [concat $core_inputs $core_reset] $core_outputs

  # The system releases each reset from a flop of its own clock, so a reset
  # port gets the delays of a data port on that clock.
  if {$has_pclk} {
    port_delays pclk $pclk_period [concat $apb_inputs $apb_reset] $apb_outputs
  }

  set_load 2.0 [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_inputs $apb_inputs]

  # OpenSTA 3.1 accepts set_ideal_network but ignores it. Before placement the
  # reset ports are therefore given no driving cell, so each drives its
  # unbuffered net with no delay. At layout they are driven like the data
  # ports, through the tree that the flow has built.
  if {$layout} {
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_reset $apb_reset]
  }
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Every path between clk and pclk ends at a synchronizer, at the held request
# payload or at the read response, which are sampled only after a handshake
# through lps_sync. The release of the core reset into the pclk flops of
# lps_csr is also such a path. Each is bounded by one period of its capturing clock,
# without clock latency, so that the data settles within one destination
# cycle of the synchronized control. Hold is cut, because the two clocks have
# no phase relation.
if {$has_pclk} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $pclk_period
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
}
