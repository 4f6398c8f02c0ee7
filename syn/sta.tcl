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

# Kept modules are separated by "/" and flattened ones by ".", so patterns
# use $sep wherever a unit boundary falls.
set sep {[./]}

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

set all_cells {}
set macros    {}
set all_regs  {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} continue
  lappend all_cells $cell
  if {[string match fake* [get_property $cell ref_name]]} {
    lappend macros $cell
  }
}
foreach cell [all_registers -cells] {
  if {![string match fake* [get_property $cell ref_name]]} {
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

section "worst path list"
capture {report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
             -unique_paths_to_endpoint -fields {fanout} -format full -digits 0}

# -----------------------------------------------------------------------------
# Named paths
# -----------------------------------------------------------------------------

if {$top eq "lps_match_slice"} {

  section "path grant_half"
  capture {report_checks -path_delay max -through [get_nets -regexp {.*offer.*}] \
               -fields {net fanout} -format full -digits 0}

} elseif {$top in {lps_iq64_top lps_cioq2_top}} {

  set last_engine [expr {$top eq "lps_cioq2_top" ? 1 : 0}]
  set match_any   "u_match${sep}"
  set match_last  "g_engine\\\\?\\\[$last_engine\\\\?\\\]${sep}u_match${sep}"
  set bank        "u_voq_image${sep}.*u_bank${sep}"

  # IQ64 has no engine B bypass, so the record of engine A is registered in
  # lps_align and the path ends there.
  if {$top eq "lps_cioq2_top"} {
    set record_end [registers "u_grant_tx${sep}" {(word_q|tx_word)}]
  } else {
    set record_end [registers "u_align${sep}" "${sep}delayed"]
  }
  named_path engine_b_to_grant_word [registers $match_last] $record_end

  named_path nonempty_to_sampling \
      [registers $bank "${sep}nonempty"] \
      [registers $match_any "${sep}(full_col|first_col|class_col)"]

  # A commit waits in the bank's pending registers for its own read cycle.
  named_path commit_to_bank_read \
      [registers $match_any] \
      [concat [registers $bank "${sep}(pending|modify_)"] \
              [lmap cell $macros {
                 if {![regexp "u_bank_ram${sep}" [get_full_name $cell]]} continue
                 set cell
               }]]

  named_path commit_to_bitmap \
      [registers $match_any] \
      [registers $bank "${sep}(nonempty|at_least_two)"]

  named_path commit_to_deficit \
      [registers $match_any] \
      [registers "u_req${sep}" "${sep}deficit"]

  # IQ64 has per-output XOFF and no credit registers. The counters drive the
  # credit output directly, so the kept lps_credit names them after the port.
  if {$top eq "lps_cioq2_top"} {
    named_path commit_to_credit \
        [registers $match_any] \
        [registers "u_credit${sep}" "${sep}credit(_q)?\\\["]
  }

  # worst endpoint slack per unit, flops and macros
  section units
  set unit_cells [dict create]
  foreach unit {u_link_rx u_voq_image u_credit u_req u_match u_align u_grant_tx u_csr} {
    set cells [concat [registers "${unit}${sep}"] [lmap cell $macros {
      if {![regexp "${unit}${sep}" [get_full_name $cell]]} continue
      set cell
    }]]
    dict set unit_cells $unit $cells
    if {[llength $cells] == 0} {
      puts $report [format "%-12s %8s %8s" $unit none 0]
      continue
    }
    set worst none
    set ends  {}
    foreach path_end [find_timing_paths -path_delay max -to $cells] {
      set slack [get_property $path_end slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
        set ends  [list [get_full_name [get_property $path_end startpoint]] \
                        [get_full_name [get_property $path_end endpoint]]]
      }
    }
    if {$worst ne "none"} {
      set worst [format %.0f $worst]
    }
    puts $report [format "%-12s %8s %8d %s" $unit $worst [llength $cells] [join $ends " "]]
  }

  # full report of the worst path into every unit
  dict for {unit cells} $unit_cells {
    if {[llength $cells] == 0} continue
    section "unit path $unit"
    capture [list report_checks -path_delay max -to $cells -fields {fanout} \
                 -format full -digits 0]
  }
}

close $report
