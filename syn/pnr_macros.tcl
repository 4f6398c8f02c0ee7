# =============================================================================
# pnr_macros.tcl : macro rows inside the core for unit layout
# =============================================================================

# The macro placer put the macros against the die edge, where the input
# buffers of the pins found no rows. They are placed in rows inside the core
# instead, one master per row, with 16 um between neighbours. The gap leaves
# room for the pins on the left edge of the register files and for rows wide
# enough to take tap cells.

set block   [ord::get_db_block]
set dbu     [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]
set gap     16.0
set start_x 26.0
set start_y 26.0
set limit_x [expr {[$core xMax] / double($dbu) - $gap}]

# -----------------------------------------------------------------------------
# Macros by master
# -----------------------------------------------------------------------------

set by_master [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend by_master [$master getName] [$inst getName]
  }
}

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

set y $start_y
foreach master [lsort [dict keys $by_master]] {
  set lib_master [[ord::get_db] findMaster $master]
  set width      [expr {[$lib_master getWidth] / double($dbu)}]
  set height     [expr {[$lib_master getHeight] / double($dbu)}]
  set x          $start_x

  foreach name [lsort -dictionary [dict get $by_master $master]] {
    if {$x + $width > $limit_x} {
      set x $start_x
      set y [expr {$y + $height + $gap}]
    }
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap}]
  }
  set y [expr {$y + $height + $gap}]
}
