# =============================================================================
# pnr_align_macros.tcl : macro placement of lps_align at layout
# =============================================================================

# The macro placer put the macros against the die edge, where the input
# buffers of the pins found no rows. They are placed in rows inside the core
# instead, with 16 um between neighbours for the pins on their left edge and
# for rows wide enough to take tap cells.

set grant_rams 10
set xbar_rams  7

# -----------------------------------------------------------------------------
# Grant delay line, fakeregfile_64x64 (8.36 x 28 um)
# -----------------------------------------------------------------------------

for {set ram 0} {$ram < $grant_rams} {incr ram} {
  set column [expr {$ram % 5}]
  set row    [expr {$ram / 5}]
  place_macro -macro_name "u_grant/g_ram\\\[$ram\\\].u_ram/g_rf64x64.u_macro" \
    -location [list [expr {26 + 24.36 * $column}] [expr {26 + 42 * $row}]] \
    -orientation R0
}

# -----------------------------------------------------------------------------
# Crossbar delay line, fakeram7_128x64 (16.72 x 21.6 um)
# -----------------------------------------------------------------------------

for {set ram 0} {$ram < $xbar_rams} {incr ram} {
  set column [expr {$ram % 4}]
  set row    [expr {$ram / 4}]
  place_macro -macro_name "g_xbar\\\[0\\\].u_xbar/g_ram\\\[$ram\\\].u_ram/g_ram128x64.u_macro" \
    -location [list [expr {26 + 32.72 * $column}] [expr {110 + 35.6 * $row}]] \
    -orientation R0
}
