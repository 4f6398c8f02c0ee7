# =============================================================================
# pnr_sta.tcl : routed design summary at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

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

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------

# The flow extracts the routed design at finish. A missing SPEF would leave
# the timing on placement estimates, so it stops the report.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_sta: no $spef"
}
read_spef $spef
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

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    section "worst path $corner $delay"
    puts $report [string trimright [captured {report_checks -path_delay $delay \
      -corner $corner -fields {fanout cap slew} -digits 1 -group_path_count 1}]]
  }
}

close $report
