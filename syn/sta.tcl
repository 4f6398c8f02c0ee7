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

# The reset ports have no driving cell here (see the SDC), so recovery and
# removal measure the input delay at the flops they reach without the tree of
# placement. The nets of the registered distribution get the tree below.
set sta_recovery_removal_checks_enabled 1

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

# slack and endpoint of the worst path found, or an empty list
proc worst_end {args} {
  set ends [find_timing_paths -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    return {}
  }
  set end [lindex $ends 0]
  return [list [format %.0f [get_property $end slack]] \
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

# -----------------------------------------------------------------------------
# Reset stages before placement
# -----------------------------------------------------------------------------

# A flop of the registered distribution drives the reset pins of a whole
# unit through one unbuffered net, which would time as one gate driving
# thousands of pins. Each such net gets a tree of buffers with no wire in the
# netlist that OpenSTA holds, to time the stages as placement will build them.
set reset_tree_cell   BUFx4_ASAP7_75t_R
set reset_tree_fanout 16
set reset_tree_count  0

proc child_name {inst name} {
  if {$inst eq "NULL" || [$inst parent] eq "NULL"} {
    return $name
  }
  return "[get_full_name $inst]/$name"
}

# loads of one local net onto buffers, weight left on the net
proc reset_tree_level {net loads fixed} {
  set inst [$net instance]
  while {[llength $loads] > 1} {
    set total $fixed
    foreach load $loads {
      incr total [lindex $load 1]
    }
    if {$total <= $::reset_tree_fanout} break
    set groups {}
    set group  {}
    set weight 0
    foreach load $loads {
      lassign $load pin w
      if {$weight > 0 && $weight + $w > $::reset_tree_fanout} {
        lappend groups $group
        set group  {}
        set weight 0
      }
      lappend group $pin
      incr weight $w
    }
    lappend groups $group
    set loads {}
    foreach group $groups {
      set id   [incr ::reset_tree_count]
      set buf  [child_name $inst lps_rtree_buf_$id]
      set wire [child_name $inst lps_rtree_net_$id]
      make_instance $buf $::reset_tree_cell
      make_net $wire
      connect_pin [get_full_name $net] $buf/A
      connect_pin $wire $buf/Y
      foreach pin $group {
        set name [get_full_name $pin]
        disconnect_pin [get_full_name $net] $name
        connect_pin $wire $name
      }
      lappend loads [list [get_pins $buf/A] 1]
    }
  }
  set total $fixed
  foreach load $loads {
    incr total [lindex $load 1]
  }
  return $total
}

# one local net and every net beyond it except through the pin entered by,
# weight put on that pin
proc reset_tree_net {net from} {
  set loads {}
  set fixed 0
  set it [$net pin_iterator]
  while {[$it has_next]} {
    set pin [$it next]
    if {$pin eq $from} continue
    if {[$pin is_hierarchical]} {
      if {[get_property $pin direction] ne "input"} continue
      set inner [[$pin term] net]
      if {$inner eq "NULL"} continue
      set w [reset_tree_net $inner [$pin term]]
      if {$w > 0} {
        lappend loads [list $pin $w]
      }
    } elseif {[get_property $pin direction] eq "input"} {
      lappend loads [list $pin 1]
    }
  }
  $it finish
  set it [$net term_iterator]
  while {[$it has_next]} {
    set term [$it next]
    if {$term eq $from} continue
    set outer [[$term pin] net]
    if {$outer ne "NULL"} {
      incr fixed [reset_tree_net $outer [$term pin]]
    }
  }
  $it finish
  return [reset_tree_level $net $loads $fixed]
}

# leaf drivers of the reset nets other than ports and tie cells
proc reset_stage_drivers {} {
  set nets {}
  foreach pin [all_registers -async_pins] {
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} continue
    dict set nets [get_full_name [$net highest_connected_net]] [$net highest_connected_net]
  }
  set drivers {}
  dict for {name net} $nets {
    set it [$net connected_pin_iterator]
    while {[$it has_next]} {
      set pin [$it next]
      if {![$pin is_leaf] || ![$pin is_driver]} continue
      set cell [get_property [$pin instance] ref_name]
      if {[string match TIE* $cell]} continue
      dict set drivers [get_full_name $pin] $pin
    }
    $it finish
  }
  return [dict values $drivers]
}

foreach driver [reset_stage_drivers] {
  reset_tree_net [$driver net] $driver
}

# fanout of every stage driver, the new buffers included
foreach driver [reset_stage_drivers] {
  set loads 0
  set it [[[$driver net] highest_connected_net] connected_pin_iterator]
  while {[$it has_next]} {
    set pin [$it next]
    if {[$pin is_leaf] && [$pin is_load]} {
      incr loads
    }
  }
  $it finish
  if {$loads > $reset_tree_fanout} {
    error "reset tree: [get_full_name $driver] drives $loads loads"
  }
}

section counts
puts $report "cells   [llength $all_cells]"
puts $report "flops   [llength $all_regs]"
puts $report "macros  [llength $macros]"
puts $report "reset_tree_buffers $reset_tree_count"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

section summary
puts $report "worst_slack [format %.0f [worst_slack -max]]"
puts $report "tns         [format %.0f [total_negative_slack -max]]"
puts $report "hold_slack  [format %.0f [worst_slack -min]]"

section "worst paths"
capture {report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -sort_by_slack \
             -unique_paths_to_endpoint -format summary -digits 0}

section "worst path"
capture {report_checks -path_delay max -sort_by_slack -fields {fanout} -format full -digits 0}

section "worst path list"
capture {report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
             -unique_paths_to_endpoint -fields {fanout} -format full -digits 0}

# -----------------------------------------------------------------------------
# Resets, clock crossings and irq
# -----------------------------------------------------------------------------

set reset_pins [reset_endpoints]

section resets
foreach port {rst_n presetn stages} {
  if {![dict exists $reset_pins $port]} {
    puts $report [format "%-8s absent" $port]
    continue
  }
  set pins [dict get $reset_pins $port]
  set recovery none
  set removal  none
  if {[llength $pins] > 0} {
    set recovery [slack_or_none [worst_end -path_delay max {*}[reset_from $port] -to $pins]]
    set removal  [slack_or_none [worst_end -path_delay min {*}[reset_from $port] -to $pins]]
  }
  puts $report [format "%-8s endpoints %6d recovery %6s removal %6s" \
                    $port [llength $pins] $recovery $removal]
}

dict for {port pins} $reset_pins {
  if {[llength $pins] == 0} continue
  section "reset path $port"
  capture [list report_checks -path_delay max {*}[reset_from $port] -to $pins -sort_by_slack \
               -fields {fanout} -format full -digits 0]
}

# Hold is cut between the clocks, so only the maximum delay is checked.
set crossings {}
if {[llength [get_clocks -quiet pclk]] > 0} {
  set crossings {clk_to_pclk {clk pclk} pclk_to_clk {pclk clk}}
}

section crossings
if {[llength $crossings] == 0} {
  puts $report "pclk     absent"
}
foreach {name clocks} $crossings {
  lassign $clocks from to
  set found [worst_end -path_delay max -from [get_clocks $from] -to [get_clocks $to]]
  puts $report [format "%-12s %6s %s" $name [slack_or_none $found] [lindex $found 1]]
}

foreach {name clocks} $crossings {
  lassign $clocks from to
  section "crossing path $name"
  capture [list report_checks -path_delay max -from [get_clocks $from] \
               -to [get_clocks $to] -fields {fanout} -format full -digits 0]
}

section irq
if {[llength [get_ports -quiet irq]] == 0} {
  puts $report "irq      absent"
} else {
  set setup [slack_or_none [worst_end -path_delay max -to [get_ports irq]]]
  set hold  [slack_or_none [worst_end -path_delay min -to [get_ports irq]]]
  set clock [get_name [get_property [lindex [find_timing_paths -to [get_ports irq]] 0] endpoint_clock]]
  puts $report [format "irq      clock %s setup %6s hold %6s" $clock $setup $hold]
}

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
