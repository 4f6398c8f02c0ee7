# =============================================================================
# reset_probe_pins.tcl : fixed pins of the reset probe
# =============================================================================

# The flow sources this file inside a procedure, so its settings are kept in
# a namespace of their own.
namespace eval reset_probe_pins {
  variable block  [ord::get_db_block]
  variable dbu    [$block getDbUnitsPerMicron]
  variable die    [$block getDieArea]
  variable width  [expr {[$die dx] / double($dbu)}]
  variable height [expr {[$die dy] / double($dbu)}]

  # The flow clears IO_PLACER_H and IO_PLACER_V in the floorplan step, so the
  # platform's pin layers are named here. Each pin is as long as the minimum
  # area of its layer needs.
  variable layer_h    M4
  variable layer_v    M5
  variable pin_width  0.024
  variable pin_length 0.096

  # distance of each pin of a leaf pair from the centre of its slot (um)
  variable pair_offset 0.5

  # ---------------------------------------------------------------------------
  # Edge positions
  # ---------------------------------------------------------------------------

  # Position s along the perimeter, counter-clockwise from the lower left
  # corner, as a point on the die edge with its layer and pin size.
  proc edge_point {s} {
    variable width
    variable height
    variable layer_h
    variable layer_v
    variable pin_width
    variable pin_length

    if {$s < $width} {
      return [list $layer_v $s 0.0 [list $pin_width $pin_length]]
    }
    set s [expr {$s - $width}]
    if {$s < $height} {
      return [list $layer_h $width $s [list $pin_length $pin_width]]
    }
    set s [expr {$s - $height}]
    if {$s < $width} {
      return [list $layer_v [expr {$width - $s}] $height [list $pin_width $pin_length]]
    }
    set s [expr {$s - $width}]
    return [list $layer_h 0.0 [expr {$height - $s}] [list $pin_length $pin_width]]
  }

  proc fix_pin {name s} {
    lassign [edge_point $s] layer x y size
    place_pin -pin_name $name -layer $layer -location [list $x $y] -pin_size $size \
      -force_to_die_boundary
  }

  # ---------------------------------------------------------------------------
  # Clock and reset
  # ---------------------------------------------------------------------------

  # both at the middle of the lower edge, between two leaf slots
  variable middle [expr {$width / 2.0}]
  fix_pin clk   [expr {$middle - 0.25}]
  fix_pin rst_n [expr {$middle + 0.25}]

  # ---------------------------------------------------------------------------
  # Leaves
  # ---------------------------------------------------------------------------

  # Leaf i takes slot i of equal slots round the perimeter, with its D input
  # just before the slot centre and its Q output just after it.
  variable leaves 0
  foreach bterm [$block getBTerms] {
    if {[regexp {^leaf_d\[\d+\]$} [$bterm getName]]} {
      incr leaves
    }
  }
  if {$leaves == 0} {
    error "reset_probe_pins: no leaf_d pins"
  }
  variable slot [expr {2.0 * ($width + $height) / $leaves}]

  for {set i 0} {$i < $leaves} {incr i} {
    set centre [expr {($i + 0.5) * $slot}]
    set d      [expr {$centre - $pair_offset}]
    set q      [expr {$centre + $pair_offset}]

    # at least 0.5 um from clk and rst_n
    if {abs($d - $middle) < 0.75 || abs($q - $middle) < 0.75} {
      error "reset_probe_pins: leaf $i falls on the clock and reset pins"
    }

    if {[$block findBTerm "leaf_q\[$i\]"] eq "NULL"} {
      error "reset_probe_pins: no leaf_q\[$i\]"
    }
    fix_pin "leaf_d\[$i\]" $d
    fix_pin "leaf_q\[$i\]" $q
  }

  puts "reset_probe_pins: [expr {2 * $leaves + 2}] pins fixed,\
        [format %.3f $slot] um per leaf"
}
