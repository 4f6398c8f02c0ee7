# =============================================================================
# reset_probe_trees.tcl : probe reset trees after global routing
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# Detailed routing adds no buffers, so the trees are taken after global routing
# and timed on parasitics estimated from the global routes.
load_design 5_1_grt.odb 5_1_grt.sdc
estimate_parasitics -global_routing
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# the nets driven by the port, by the root flop and by the copy flops
set stage_names {rst_n root copy}

# -----------------------------------------------------------------------------
# Cell kinds
# -----------------------------------------------------------------------------

# STA and the database escape instance names differently, so registers and
# their asynchronous pins are matched by master and pin name.
foreach cell [all_registers -cells] {
  set register([get_property $cell ref_name]) 1
}
foreach pin [all_registers -async_pins] {
  set async([get_property [$pin instance] ref_name]/[get_property $pin lib_pin_name]) 1
}

proc kind {master} {
  if {[info exists ::kinds($master)]} {
    return $::kinds($master)
  }
  set kind other
  set cells [get_lib_cells -quiet */$master]
  if {[info exists ::register($master)]} {
    set kind register
  } elseif {[llength $cells] > 0 && [get_property [lindex $cells 0] is_buffer]} {
    set kind buffer
  } elseif {[llength $cells] > 0 && [get_property [lindex $cells 0] is_inverter]} {
    set kind inverter
  }
  set ::kinds($master) $kind
  return $kind
}

# -----------------------------------------------------------------------------
# Trees
# -----------------------------------------------------------------------------

# Follows a net through buffers and inverters. The level of a pin is the
# number of buffers between the driver and the pin.
proc walk {net level} {
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] ni {INPUT INOUT}} continue
    set inst   [$iterm getInst]
    set master [[$inst getMaster] getName]
    set kind   [kind $master]
    if {$kind eq "register"} {
      set name [[$iterm getMTerm] getName]
      if {[info exists ::async($master/$name)]} {
        lappend ::tree(pins) [list $inst $name $level]
      } else {
        lappend ::tree(other) "[$inst getName]/$name"
      }
    } elseif {$kind in {buffer inverter}} {
      incr ::tree($kind)
      set next [expr {$kind eq "buffer" ? $level + 1 : $level}]
      foreach out [$inst getITerms] {
        if {[$out getIoType] eq "OUTPUT" && [$out getNet] ne "NULL"} {
          walk [$out getNet] $next
        }
      }
    } else {
      lappend ::tree(other) "[$inst getName] ($master)"
    }
  }
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "OUTPUT"} {
      lappend ::tree(other) [$bterm getName]
    }
  }
}

proc tree {net} {
  array unset ::tree
  array set ::tree {buffer 0 inverter 0 pins {} other {}}
  walk $net 0
  return [array get ::tree]
}

proc output_nets {inst} {
  set nets {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getIoType] eq "OUTPUT" && [$iterm getNet] ne "NULL"} {
      lappend nets [$iterm getNet]
    }
  }
  return $nets
}

# -----------------------------------------------------------------------------
# Stages
# -----------------------------------------------------------------------------

# A flop whose output reaches reset pins drives a net of the next stage. The
# other flops are leaves.
set nets [list [[$block findBTerm rst_n] getNet]]
set rows {}
set reached 0
set index 0
while {[llength $nets] > 0} {
  if {$index >= [llength $stage_names]} {
    error "reset_probe_trees: more than [llength $stage_names] reset stages"
  }
  set name [lindex $stage_names $index]
  set buffers   0
  set inverters 0
  set per_net   {}
  set levels    {}
  set pins      {}
  foreach net $nets {
    array set found [tree $net]
    if {[llength $found(other)] > 0} {
      error "reset_probe_trees: $name net [$net getName] reaches [lindex $found(other) 0]"
    }
    incr buffers   $found(buffer)
    incr inverters $found(inverter)
    lappend per_net $found(buffer)
    foreach pin $found(pins) {
      lappend levels [lindex $pin 2]
      lappend pins   $pin
    }
  }
  if {[llength $pins] == 0} {
    error "reset_probe_trees: $name nets reach no reset pin"
  }
  incr reached [llength $pins]
  set stage_pins($name) $pins
  lappend rows [list $name [llength $nets] [llength $pins] $buffers $inverters \
                  [tcl::mathfunc::min {*}$per_net] [tcl::mathfunc::max {*}$per_net] \
                  [tcl::mathfunc::min {*}$levels] [tcl::mathfunc::max {*}$levels]]

  set next {}
  set seen [dict create]
  foreach pin $pins {
    set inst [lindex $pin 0]
    if {[dict exists $seen [$inst getName]]} continue
    dict set seen [$inst getName] 1
    foreach net [output_nets $inst] {
      array set found [tree $net]
      if {[llength $found(pins)] > 0} {
        lappend next $net
      }
    }
  }
  set nets $next
  incr index
}

# Every reset pin that is not tied off must belong to exactly one stage.
set expected 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[kind $master] ne "register"} continue
  foreach iterm [$inst getITerms] {
    if {![info exists async($master/[[$iterm getMTerm] getName])]} continue
    set net [$iterm getNet]
    if {$net eq "NULL"} continue
    set tied 0
    foreach driver [$net getITerms] {
      if {[$driver getIoType] eq "OUTPUT" &&
          [string match TIE* [[[$driver getInst] getMaster] getName]]} {
        set tied 1
      }
    }
    if {!$tied} {
      incr expected
    }
  }
}
if {$reached != $expected} {
  error "reset_probe_trees: stages reach $reached reset pins of $expected"
}

# -----------------------------------------------------------------------------
# Timing per stage
# -----------------------------------------------------------------------------

foreach pin [all_registers -async_pins] {
  set sta_pin([string map {\\ ""} [get_full_name $pin]]) $pin
}

proc sta_pins {pins} {
  lmap pin $pins {
    lassign $pin inst name
    set key [string map {\\ ""} "[$inst getName]/$name"]
    if {![info exists ::sta_pin($key)]} {
      error "reset_probe_trees: no timing pin $key"
    }
    set ::sta_pin($key)
  }
}

# slack, arrival at the reset pin, delay from the driving pin and buffer
# levels of the worst path
proc worst {corner delay from pins} {
  set ends [find_timing_paths -corner $corner -path_delay $delay {*}$from -to $pins \
              -sort_by_slack]
  if {[llength $ends] == 0} {
    error "reset_probe_trees: no $delay path to the pins of a stage at $corner"
  }
  set end    [lindex $ends 0]
  set points [get_property $end points]
  set first  [lindex $points 0]
  set last   [lindex $points end]

  # The points start at the port or at the flop output, not at the clock pin.
  set driver [get_property $first pin]
  if {[llength $from] > 0} {
    set driven [expr {[get_full_name $driver] eq "rst_n"}]
  } else {
    set driven [expr {[get_property $driver direction] eq "output" &&
                      [kind [get_property [$driver instance] ref_name]] eq "register"}]
  }
  if {!$driven} {
    error "reset_probe_trees: worst path at $corner starts at [get_full_name $driver]"
  }
  set levels 0
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} continue
    if {[kind [get_property [$pin instance] ref_name]] eq "buffer"} {
      incr levels
    }
  }
  set arrival [get_property $last arrival]
  return [list [get_property $end slack] $arrival \
              [expr {$arrival - [get_property $first arrival]}] $levels]
}

set report [open $::env(PNR_REPORT) w]

puts $report "## trees"
puts $report [format "%-6s %5s %5s %8s %9s %13s %10s" \
                stage nets pins buffers inverters "buffers/net" levels]
foreach row $rows {
  lassign $row name nets pins buffers inverters fewest most lowest highest
  puts $report [format "%-6s %5d %5d %8d %9d %6d to %3d %3d to %3d" \
                  $name $nets $pins $buffers $inverters $fewest $most $lowest $highest]
}

foreach corner $::env(CORNERS) {
  puts $report "\n## stages $corner"
  puts $report [format "%-6s %-8s %8s %8s %8s %6s" stage check slack arrival tree levels]
  foreach row $rows {
    set name [lindex $row 0]
    set from [expr {$name eq "rst_n" ? [list -from [get_ports rst_n]] : {}}]
    set pins [sta_pins $stage_pins($name)]
    foreach {check delay} {recovery max removal min} {
      lassign [worst $corner $delay $from $pins] slack arrival delay_ps levels
      puts $report [format "%-6s %-8s %8.1f %8.1f %8.1f %6d" \
                      $name $check $slack $arrival $delay_ps $levels]
    }
  }
}

close $report
