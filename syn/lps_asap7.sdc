# =============================================================================
# lps_asap7.sdc : Lipsia-SCH timing constraints for ASAP7
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------

set clk_period      2083
set pclk_period     10000
set port_share      0.3
set port_hold       32
set clock_ports     [get_ports -quiet {clk pclk}]
set reset_ports     [get_ports -quiet {rst_n presetn}]
set apb_inputs      [get_ports -quiet {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_outputs     [get_ports -quiet {prdata* pready pslverr}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# The APB clock is not given a frequency by the specification. 100 MHz is
# used as a typical register bus rate, slower than the core.
if {[llength [get_ports -quiet pclk]] > 0} {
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
  if {![info exists ::env(LPS_PORT_REFERENCE)] || $::env(LPS_PORT_REFERENCE) != 1} {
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

if {!$slice} {
  # core ports are every port that is not a clock, a reset or on the APB
  set other_ports [concat $clock_ports $reset_ports $apb_inputs $apb_outputs]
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
  set clk_reference [port_reference clk]

  set_input_delay  -max [expr {$port_share * $clk_period}] -clock clk {*}$clk_reference $core_inputs
  set_input_delay  -min $port_hold                         -clock clk {*}$clk_reference $core_inputs
  set_output_delay -max [expr {$port_share * $clk_period}] -clock clk {*}$clk_reference $core_outputs
  set_output_delay -min $port_hold                         -clock clk {*}$clk_reference $core_outputs

  if {[llength [get_ports -quiet pclk]] > 0} {
    set pclk_reference [port_reference pclk]

    set_input_delay  -max [expr {$port_share * $pclk_period}] -clock pclk {*}$pclk_reference $apb_inputs
    set_input_delay  -min $port_hold                          -clock pclk {*}$pclk_reference $apb_inputs
    set_output_delay -max [expr {$port_share * $pclk_period}] -clock pclk {*}$pclk_reference $apb_outputs
    set_output_delay -min $port_hold                          -clock pclk {*}$pclk_reference $apb_outputs
  }

  set_input_delay  -max 0 -clock clk $reset_ports
  set_input_delay  -min 0 -clock clk $reset_ports

  set_load 2.0 [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $core_inputs
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Both resets are asserted asynchronously and released synchronously to their
# own clock by the system. Their trees are only built at placement, so they are
# left out of timing until then.
set_false_path -from $reset_ports

# The only crossing between clk and pclk is the request and acknowledge
# handshake in lps_csr. Each side samples the other through an lps_sync stage
# and the request payload is held stable until the acknowledge returns, so no
# path between the two clocks needs a single-cycle check.
if {[llength [get_ports -quiet pclk]] > 0} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}
