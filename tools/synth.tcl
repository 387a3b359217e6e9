# ============================================================================
# synth.tcl
# gatesyn synthesis of a block with a per-unit report
# ============================================================================

set start_ms [clock milliseconds]

# The units are pairs of instance path and module, in the order of the report
lassign $argv top units file_list sdc_file out_dir threads
set liberty_files [lrange $argv 6 end]

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Takes the subset of the .f syntax that the project lists use: comments,
# +define+, +incdir+ and source files.
proc read_file_list {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle

  set sources {}
  set defines {}
  set includes {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word $line {
      if {[string match +define+* $word]} {
        lappend defines {*}[lrange [split $word +] 2 end]
      } elseif {[string match +incdir+* $word]} {
        lappend includes {*}[lrange [split $word +] 2 end]
      } else {
        lappend sources $word
      }
    }
  }
  return [list $sources $defines $includes]
}

lassign [read_file_list $file_list] sources defines includes

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $liberty_files

set read_options [list -top $top]
foreach define $defines {
  lappend read_options -define $define
}
foreach include $includes {
  lappend read_options -include $include
}
read_rtl {*}$read_options $sources

set unit_modules {}
foreach {instance module} $units {
  if {[lsearch -exact $unit_modules $module] < 0} {
    lappend unit_modules $module
  }
}
set_keep_hierarchy $unit_modules

# Without it a register may hold its complement, and equivalence fails.
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The inner stages guide the equivalence check, and leave the netlist as it is.
file mkdir $out_dir
if {[info exists ::env(FR_SYNTH_STAGES)] && $::env(FR_SYNTH_STAGES) == 1} {
  file delete -force $out_dir/stages
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/paths.txt

# ----------------------------------------------------------------------------
# Per-unit figures
# ----------------------------------------------------------------------------
# Each register endpoint counts for the unit whose instance path begins its
# name. Registers of the top level and the output ports count as the top
# level.
proc owner_of {name units} {
  foreach {instance module} $units {
    if {[string first "$instance/" $name] == 0} {
      return $instance
    }
  }
  return {}
}

set worst_of [dict create]
set worst_pin_of [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set owner [owner_of $name $units]
  set slack [get_property $pin slack_max]
  if {![dict exists $worst_of $owner] || $slack < [dict get $worst_of $owner]} {
    dict set worst_of $owner $slack
    dict set worst_pin_of $owner $name
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {![dict exists $worst_of {}] || $slack < [dict get $worst_of {}]} {
    dict set worst_of {} $slack
  }
}

# Worst path into each unit
close [open $out_dir/unit_paths.txt w]
foreach {instance module} $units {
  if {[dict exists $worst_pin_of $instance]} {
    report_checks -to [get_pins [dict get $worst_pin_of $instance]] >> $out_dir/unit_paths.txt
  }
}

proc format_slack {slack} {
  if {$slack >= 1e29} {
    return untimed
  }
  return [format %.0f $slack]
}

# Cells and macros of each unit, the rest being the top level
set cells_of [dict create]
set macros_of [dict create]
set total_cells 0
set total_macros 0
foreach cell [get_cells *] {
  set owner [owner_of [get_full_name $cell] $units]
  dict incr cells_of $owner
  incr total_cells
  if {[get_property $cell is_macro]} {
    dict incr macros_of $owner
    incr total_macros
  }
}

proc figure {table key} {
  if {[dict exists $table $key]} {
    return [dict get $table $key]
  }
  return 0
}

set rows {}
foreach {instance module} $units {
  set worst 1e30
  if {[dict exists $worst_of $instance]} {
    set worst [dict get $worst_of $instance]
  }
  lappend rows [list $module $instance [figure $cells_of $instance] [figure $macros_of $instance] \
    [format_slack $worst]]
}
set glue_worst 1e30
if {[dict exists $worst_of {}]} {
  set glue_worst [dict get $worst_of {}]
}
lappend rows [list "$top glue" - [figure $cells_of {}] [figure $macros_of {}] [format_slack $glue_worst]]
lappend rows [list total - $total_cells $total_macros [format_slack [worst_slack -max]]]

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# The estimate lists paths module by module, so the worst is the least of all
set estimate_slack unknown
set estimate_module {}
set module {}
set handle [open $out_dir/estimate.txt r]
foreach line [split [read $handle] "\n"] {
  regexp {^Module ([^:]+):} $line -> module
  if {[regexp {^Path .*slack (-?[0-9.]+)$} $line -> value]} {
    if {$estimate_slack eq "unknown" || $value < $estimate_slack} {
      set estimate_slack $value
      set estimate_module $module
    }
  }
}
close $handle
if {$estimate_slack ne "unknown"} {
  set estimate_slack "[format %.0f $estimate_slack] ps in $estimate_module"
}

set seconds [expr {([clock milliseconds] - $start_ms) / 1000.0}]

set handle [open $out_dir/report.txt w]
puts $handle "Synthesis of $top ([join $defines {, }]), ASAP7 RVT slow corner, $threads threads"
puts $handle ""
puts $handle [format "%-18s %-26s %10s %7s %18s" Unit Instance Cells Macros "Worst slack (ps)"]
foreach row $rows {
  puts $handle [format "%-18s %-26s %10d %7d %18s" {*}$row]
}
puts $handle ""
puts $handle "Worst slack by the layout estimate: $estimate_slack"
puts $handle [format "Synthesis time: %.0f s" $seconds]
close $handle
