# =============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# =============================================================================

set top      $::env(SYN_TOP)
set report   [open $::env(SYN_REPORT) w]

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design  $top
read_sdc     $::env(SYN_SDC)

# Recovery and removal are not checked, because the reset nets are unbuffered
# until placement. Only setup and hold on data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

proc section {name} {
  puts $::report "\n## $name"
}

proc captured {command} {
  sta::redirect_string_begin
  uplevel 1 $command
  return [sta::redirect_string_end]
}

proc capture {command} {
  puts $::report [string trimright [uplevel 1 [list captured $command]]]
}

# registers whose full name matches every one of the patterns
proc registers {args} {
  set found {}
  foreach cell $::all_regs {
    set name [get_full_name $cell]
    set hit 1
    foreach pattern $args {
      if {![regexp -- $pattern $name]} {
        set hit 0
        break
      }
    }
    if {$hit} {
      lappend found $cell
    }
  }
  return $found
}

proc named_path {name from to} {
  section "path $name"
  puts $::report "from_cells [llength $from]"
  puts $::report "to_cells   [llength $to]"
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts $::report "no cells"
    return
  }
  capture [list report_checks -path_delay max -from $from -to $to \
               -fields {fanout} -format full -digits 0]
}

# -----------------------------------------------------------------------------
# Counts
# -----------------------------------------------------------------------------

set all_cells [get_cells *]
set macros    {}
set all_regs  {}
foreach cell [all_registers -cells] {
  if {[string match fake* [get_property $cell ref_name]]} {
    lappend macros $cell
  } else {
    lappend all_regs $cell
  }
}

section counts
puts $report "cells   [llength $all_cells]"
puts $report "flops   [llength $all_regs]"
puts $report "macros  [llength $macros]"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

section summary
puts $report "worst_slack [format %.0f [worst_slack -max]]"
puts $report "tns         [format %.0f [total_negative_slack -max]]"
puts $report "hold_slack  [format %.0f [worst_slack -min]]"

section "worst paths"
capture {report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
             -unique_paths_to_endpoint -format summary -digits 0}

section "worst path"
capture {report_checks -path_delay max -fields {fanout} -format full -digits 0}

# -----------------------------------------------------------------------------
# Named paths
# -----------------------------------------------------------------------------

if {$top eq "lps_match_slice"} {

  section "path grant_half"
  capture {report_checks -path_delay max -through [get_nets -regexp {.*offer.*}] \
               -fields {net fanout} -format full -digits 0}

} elseif {$top in {lps_iq64_top lps_cioq2_top}} {

  set last_engine [expr {$top eq "lps_cioq2_top" ? 1 : 0}]
  set match_any   {u_match\.}
  set match_last  "g_engine\\\[$last_engine\\\]\\.u_match\\."

  named_path engine_b_to_grant_word \
      [registers $match_last] \
      [registers {u_grant_tx\.} {word_q}]

  named_path nonempty_to_sampling \
      [registers {u_voq_image\.} {u_bank\.} {\.nonempty}] \
      [registers $match_any {(req_work|req_full|pair_class)}]

  named_path commit_to_bank_read \
      [registers $match_any] \
      [concat [registers {u_bank\.} {modify_}] \
              [lsearch -all -inline -regexp [lmap cell $macros {get_full_name $cell}] {u_bank_ram}]]

  named_path commit_to_bitmap \
      [registers $match_any] \
      [registers {u_bank\.} {(\.nonempty|at_least_two)}]

  named_path commit_to_deficit \
      [registers $match_any] \
      [registers {u_req\.} {deficit}]

  # IQ64 has per-output XOFF and no credit registers
  if {$top eq "lps_cioq2_top"} {
    named_path commit_to_credit \
        [registers $match_any] \
        [registers {u_credit\.} {credit_q}]
  }

  # worst endpoint slack per unit
  section units
  foreach unit {u_link_rx u_voq_image u_credit u_req u_match u_align u_grant_tx u_csr} {
    set cells [registers "$unit\\."]
    if {[llength $cells] == 0} {
      puts $report [format "%-12s %8s %8s" $unit none 0]
      continue
    }
    set slack [captured [list report_checks -path_delay max -to $cells -format end -digits 0]]
    set worst none
    foreach line [split $slack "\n"] {
      if {[regexp {^\S+\s+(-?\d+)\s+(-?\d+)\s+(-?\d+)\s*(\S*)} $line -> required arrival value]} {
        set worst $value
        break
      }
    }
    puts $report [format "%-12s %8s %8d" $unit $worst [llength $cells]]
  }
}

close $report
