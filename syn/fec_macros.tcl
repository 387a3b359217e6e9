# ============================================================================
# fec_macros.tcl
# Placement of the FEC decoder's register files
# ============================================================================

# The deskew FIFOs stand in a row along the bottom edge of the core and the
# data delay in a row along the top edge. Every macro is mirrored, so that its
# pins face a channel of rows on its right that is open towards the core. The
# router could not reach the 210 pins of a macro through a narrow gap, and in
# the unmirrored orientation the pins lie on a vertical track, where the router
# left thousands of spacing faults against the macro's own power rails.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left   [expr {double([$core xMin]) / $units}]
set core_bottom [expr {double([$core yMin]) / $units}]
set core_right  [expr {double([$core xMax]) / $units}]
set core_top    [expr {double([$core yMax]) / $units}]

# The x grid fits the sites and the vertical tracks, the y grid the rows and
# the M4 pin pitch.
set grid_x 0.432
set grid_y 2.16
set edge_gap 2.16

proc snap_down {value grid} {
  return [expr {floor($value / $grid + 1e-6) * $grid}]
}

proc snap_up {value grid} {
  return [expr {ceil($value / $grid - 1e-6) * $grid}]
}

# ----------------------------------------------------------------------------
# Macros by unit
# ----------------------------------------------------------------------------
set fifo_macros {}
set delay_macros {}
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] ne "BLOCK"} {
    continue
  }
  set name [$instance getName]
  if {[string match {*u_fifo*} $name]} {
    lappend fifo_macros $name
  } elseif {[string match {*u_delay*} $name]} {
    lappend delay_macros $name
  } else {
    error "fec_macros.tcl: no place for macro $name"
  }
  set macro_height [expr {double([$master getHeight]) / $units}]
}

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------
# Each macro stands at the left end of its own share of the edge, so that
# the channel on its pin side is the rest of the share.
proc place_row {macros y left right grid_x} {
  set count [llength $macros]
  set share [expr {($right - $left) / $count}]
  set index 0
  foreach name [lsort -dictionary $macros] {
    set x [snap_up [expr {$left + $index * $share}] $grid_x]
    place_macro -macro_name $name -location [list $x $y] -orientation MY
    incr index
  }
}

set bottom_y [snap_up [expr {$core_bottom + $edge_gap}] $grid_y]
set top_y [snap_down [expr {$core_top - $edge_gap - $macro_height}] $grid_y]
set row_left [expr {$core_left + $edge_gap}]
set row_right [expr {$core_right - $edge_gap}]

place_row $fifo_macros $bottom_y $row_left $row_right $grid_x
place_row $delay_macros $top_y $row_left $row_right $grid_x
