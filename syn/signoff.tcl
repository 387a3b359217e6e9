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
# The worst path of the given kind over every path group, as slack and
# endpoint, or none
proc worst_path {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  set worst 1e30
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < $worst} {
      set worst $slack
      set endpoint [get_full_name [get_property $path endpoint]]
    }
  }
  return "[format %.1f $worst] $endpoint"
}

# Each corner gives the worst setup (max) and hold (min) path over every
# endpoint, reset pins and paths through clear arcs included.
puts $signoff "section slack"
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts $signoff "slack_ps $corner $delay [worst_path -path_delay $delay -corner $corner]"
  }
}

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# The worst path from the inputs and to the outputs, each corner, against the
# smallest and largest port delays of the constraints.
puts $signoff "section ports"
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts $signoff "port_slack_ps $corner $delay inputs [worst_path -from [all_inputs -no_clocks] -path_delay $delay -corner $corner]"
    puts $signoff "port_slack_ps $corner $delay outputs [worst_path -to [all_outputs] -path_delay $delay -corner $corner]"
  }
}

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# rst_n may reach the flops only through the system reset synchronizer, whose
# paths the constraints cut, so no timed path starts at it. The datapath reset
# asserts through the clear arc of its synchronizer's chain, the later of its
# two routes, and then through the clear arcs of the datapath flops to data
# pins and ports. Its direct route through the top level's gate is earlier and
# is held in the slack section, like every other path.
set reset_paths [find_timing_paths -from [get_ports rst_n] -path_delay min_max \
                   -group_path_count 100 -endpoint_path_count 1]
puts $signoff "section reset"
puts $signoff "clear_arcs $::sta_preset_clear_arcs_enabled"
puts $signoff "rst_n_paths [llength $reset_paths]"

set dp_clears  [get_pins {u_dp_reset.chain*/RESETN}]
set dp_outputs [get_pins {u_dp_reset.chain*/QN}]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts $signoff "clear_slack_ps $corner $delay [worst_path -through $dp_clears -through $dp_outputs -path_delay $delay -corner $corner]"
  }
}

puts $signoff "section end"
close $signoff
