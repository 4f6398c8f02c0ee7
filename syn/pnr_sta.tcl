# =============================================================================
# pnr_sta.tcl : routed design summary at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# PNR_STAGE=grt times the global-routing database instead of the final one
set stage [expr {[info exists ::env(PNR_STAGE)] ? $::env(PNR_STAGE) : "final"}]
switch -- $stage {
  final   { load_design 6_final.odb 6_final.sdc }
  grt     { load_design 5_1_grt.odb 5_1_grt.sdc }
  default { error "pnr_sta: unknown PNR_STAGE $stage" }
}

set report [open $::env(PNR_REPORT) w]
set block  [ord::get_db_block]

proc section {name} {
  puts $::report "\n## $name"
}

proc captured {command} {
  sta::redirect_string_begin
  uplevel 1 $command
  return [sta::redirect_string_end]
}

# slack and endpoint of the worst path found, or an empty list
proc worst_end {args} {
  set ends [find_timing_paths -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    return {}
  }
  set end [lindex $ends 0]
  return [list [format %.1f [get_property $end slack]] \
              [get_full_name [get_property $end endpoint]]]
}

proc slack_or_none {found} {
  expr {[llength $found] ? [lindex $found 0] : "none"}
}

# paths of a reset port start at the port, those of the stages anywhere
proc reset_from {port} {
  if {$port eq "stages"} {
    return {}
  }
  return [list -from [get_ports $port]]
}

# asynchronous set and reset pins reached from each reset port, and the
# pins reset from inside the design
proc reset_endpoints {} {
  foreach pin [all_registers -async_pins] {
    set async([get_full_name $pin]) 1
  }

  # tied-off pins, through every level of the hierarchy
  foreach cell [get_cells -hierarchical -filter "ref_name =~ TIE*" *] {
    foreach pin [get_pins -of_objects $cell -filter "direction==output"] {
      set net [$pin net]
      if {$net eq "NULL"} continue
      set it [[$net highest_connected_net] connected_pin_iterator]
      while {[$it has_next]} {
        unset -nocomplain async([get_full_name [$it next]])
      }
      $it finish
    }
  }
  set found [dict create]
  foreach port {rst_n presetn} {
    if {[llength [get_ports -quiet $port]] == 0} continue
    dict set found $port [lmap pin [get_fanout {*}[reset_from $port] -flat -endpoints_only] {
      if {![info exists async([get_full_name $pin])]} continue
      unset async([get_full_name $pin])
      set pin
    }]
  }

  # The pins left are cleared by a flop of the registered distribution.
  dict set found stages [lmap pin [all_registers -async_pins] {
    if {![info exists async([get_full_name $pin])]} continue
    set pin
  }]
  return $found
}

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------

# The flow extracts the routed design at finish. A missing SPEF would leave
# the timing on placement estimates, so it stops the report. Before detailed
# routing no net has a wire, so the unrouted line then counts every net.
if {$stage eq "grt"} {
  estimate_parasitics -global_routing
} else {
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    error "pnr_sta: no $spef"
  }
  read_spef $spef
}
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------

set cells    0
set macros   0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}
set flops [llength [all_registers -cells]]

section "counts"
puts $report [format "%-10s %d" cells    $cells]
puts $report [format "%-10s %d" flops    [expr {$flops - $macros}]]
puts $report [format "%-10s %d" macros   $macros]
puts $report [format "%-10s %d" physical $physical]

section "macros"
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    puts $report [format "%-24s %s" [$master getName] [$inst getName]]
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted.
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} continue
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "pnr_sta: unrouted [$net getName]"
  }
}

section "routing"
puts $report [format "%-10s %d" nets     $nets]
puts $report [format "%-10s %d" unrouted $unrouted]

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------

# Every port must carry its own delays and every endpoint a clock.
section "constraints"
puts $report [string trimright [captured {check_setup -verbose -no_input_delay \
  -no_output_delay -unconstrained_endpoints -multiple_clock -no_clock -loops \
  -generated_clocks}]]
puts $report "end"

foreach corner $::env(CORNERS) {
  section "corner $corner"
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$delay]
    set tns   [sta::total_negative_slack -corner $corner -$delay]
    puts $report [format "%-10s %.1f" "${check}_ws"  $slack]
    puts $report [format "%-10s %.1f" "${check}_tns" $tns]
  }
}

# -----------------------------------------------------------------------------
# Resets, clock crossings and irq per corner
# -----------------------------------------------------------------------------

set reset_pins [reset_endpoints]
set crossings  {}
if {[llength [get_clocks -quiet pclk]] > 0} {
  set crossings {clk_to_pclk {clk pclk} pclk_to_clk {pclk clk}}
}

foreach corner $::env(CORNERS) {
  section "resets $corner"
  foreach port {rst_n presetn stages} {
    if {![dict exists $reset_pins $port]} {
      puts $report [format "%-8s absent" $port]
      continue
    }
    set pins     [dict get $reset_pins $port]
    set recovery none
    set removal  none
    if {[llength $pins] > 0} {
      set recovery [slack_or_none [worst_end -corner $corner -path_delay max \
                                     {*}[reset_from $port] -to $pins]]
      set removal  [slack_or_none [worst_end -corner $corner -path_delay min \
                                     {*}[reset_from $port] -to $pins]]
    }
    puts $report [format "%-8s endpoints %6d recovery %8s removal %8s" \
                      $port [llength $pins] $recovery $removal]
  }

  # Hold is cut between the clocks, so only the maximum delay is checked.
  section "crossings $corner"
  if {[llength $crossings] == 0} {
    puts $report "pclk     absent"
  }
  foreach {name clocks} $crossings {
    lassign $clocks from to
    set found [worst_end -corner $corner -path_delay max \
                 -from [get_clocks $from] -to [get_clocks $to]]
    puts $report [format "%-12s %8s %s" $name [slack_or_none $found] [lindex $found 1]]
  }

  section "irq $corner"
  if {[llength [get_ports -quiet irq]] == 0} {
    puts $report "irq      absent"
  } else {
    set setup [slack_or_none [worst_end -corner $corner -path_delay max -to [get_ports irq]]]
    set hold  [slack_or_none [worst_end -corner $corner -path_delay min -to [get_ports irq]]]
    set clock [get_name [get_property [lindex [find_timing_paths -corner $corner \
                                                 -to [get_ports irq]] 0] endpoint_clock]]
    puts $report [format "irq      clock %s setup %8s hold %8s" $clock $setup $hold]
  }
}

foreach corner $::env(CORNERS) {
  dict for {port pins} $reset_pins {
    if {[llength $pins] == 0} continue
    section "reset path $corner $port"
    puts $report [string trimright [captured {report_checks -path_delay max -corner $corner \
      {*}[reset_from $port] -to $pins -sort_by_slack -fields {fanout cap slew} -digits 1}]]
  }
  foreach {name clocks} $crossings {
    lassign $clocks from to
    section "crossing path $corner $name"
    puts $report [string trimright [captured {report_checks -path_delay max -corner $corner \
      -from [get_clocks $from] -to [get_clocks $to] -fields {fanout cap slew} -digits 1}]]
  }
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    section "worst path $corner $delay"
    puts $report [string trimright [captured {report_checks -path_delay $delay \
      -corner $corner -fields {fanout cap slew} -digits 1 -group_path_count 1 -sort_by_slack}]]
  }
}

close $report
