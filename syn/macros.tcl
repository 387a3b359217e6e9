# ============================================================================
# macros.tcl
# Placement of the histogram register files
# ============================================================================

# The four register files stand in one column at the left edge, mirrored so
# that the pins of all four face the core. The macro placer put two of them
# with their pin edges two microns from a neighbour, and the router could not
# reach the 210 pins of each through that channel.
set macro_x 2.592
set macro_rows {21.6 71.28 120.96 170.64}

for {set ram 0} {$ram < 4} {incr ram} {
  place_macro \
    -macro_name "u_hist/g_ram\\\[$ram\\\].u_ram.g_macro.g_bank\\\[0\\\].g_column\\\[0\\\].u_macro" \
    -location [list $macro_x [lindex $macro_rows $ram]] \
    -orientation MY
}
