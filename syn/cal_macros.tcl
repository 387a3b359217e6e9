# ============================================================================
# cal_macros.tcl
# Macro placement of the calibration engine
# ============================================================================

# The engine holds no macro, and the flow sources this script only when the
# netlist has one. A macro that appears there has no planned place, so the
# layout stops.
foreach instance [[ord::get_db_block] getInsts] {
  if {[[$instance getMaster] getType] eq "BLOCK"} {
    error "cal_macros.tcl: no place for macro [$instance getName]"
  }
}
