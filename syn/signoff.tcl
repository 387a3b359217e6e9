# ============================================================================
# signoff.tcl
# Final figures of the layout by corner
# ============================================================================

set signoff_file $::env(REPORTS_DIR)/fr_signoff.rpt
set signoff [open $signoff_file w]
set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Taps, fillers and decaps are left out of the count and the area, so that
# both cover the cells and macros of the routed netlist.
set physical_only {TAPCELL* FILLER* DECAP*}
set cells 0
set macros 0
set cell_area 0.0
set units [$block getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set name [$master getName]
  set skip 0
  foreach pattern $physical_only {
    if {[string match $pattern $name]} {
      set skip 1
    }
  }
  if {$skip} {
    continue
  }
  incr cells
  if {[$master getType] eq "BLOCK"} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]

puts $signoff "section cells"
puts $signoff "cells $cells"
puts $signoff "macros $macros"
puts $signoff "cell_area_um2 [format %.1f $cell_area]"
puts $signoff "core_area_um2 [format %.1f $core_area]"
puts $signoff "utilization_percent [format %.1f [expr {100.0 * $cell_area / $core_area}]]"

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "section routing"
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"

# ----------------------------------------------------------------------------
# Slack by corner
# ----------------------------------------------------------------------------
# Each corner gives the worst setup (max) and hold (min) path over every
# endpoint, reset pins included.
puts $signoff "section slack"
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $signoff "slack_ps $corner $delay none"
      continue
    }
    set worst 1e30
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < $worst} {
        set worst $slack
        set endpoint [get_full_name [get_property $path endpoint]]
      }
    }
    puts $signoff "slack_ps $corner $delay [format %.1f $worst] $endpoint"
  }
}
puts $signoff "section end"
close $signoff
