# ============================================================================
# synth.tcl
# gatesyn synthesis of fr_top with a per-unit report
# ============================================================================

set start_ms [clock milliseconds]

lassign $argv file_list sdc_file out_dir threads
set liberty_files [lrange $argv 4 end]
set top fr_top

# Instance and module of each unit, in the order of the report
set units {
  u_regs       fr_regs
  u_ingress    fr_ingress
  u_ffe        fr_ffe
  u_dfe        fr_dfe
  u_decode     fr_decode
  u_prbs_check fr_prbs_check
  u_cdr        fr_cdr
  u_mlse       fr_mlse
  u_adapt      fr_adapt
  u_hist       fr_hist
}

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
  lappend unit_modules $module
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
# Each register endpoint counts for the unit that holds it. Registers of the
# top level and the output ports count as the top level.
set worst_of [dict create]
set worst_pin_of [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set owner [lindex [split $name /] 0]
  set slack [get_property $pin slack_max]
  if {![dict exists $worst_of $owner] || $slack < [dict get $worst_of $owner]} {
    dict set worst_of $owner $slack
    dict set worst_pin_of $owner $name
  }
}

# Worst path into each unit
close [open $out_dir/unit_paths.txt w]
foreach {instance module} $units {
  if {[dict exists $worst_pin_of $instance]} {
    report_checks -to [get_pins [dict get $worst_pin_of $instance]] >> $out_dir/unit_paths.txt
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {![dict exists $worst_of $top] || $slack < [dict get $worst_of $top]} {
    dict set worst_of $top $slack
  }
}

proc format_slack {slack} {
  if {$slack >= 1e29} {
    return untimed
  }
  return [format %.0f $slack]
}

set unit_cells 0
set rows {}
foreach {instance module} $units {
  set count [llength [get_cells $instance/*]]
  incr unit_cells $count
  set worst 1e30
  if {[dict exists $worst_of $instance]} {
    set worst [dict get $worst_of $instance]
  }
  lappend rows [list $module $count [format_slack $worst]]
}

# Top-level glue: synchronizers, count delays and the output ports
set total_cells [llength [get_cells *]]
set glue_worst 1e30
dict for {owner slack} $worst_of {
  if {![dict exists $units $owner] && $slack < $glue_worst} {
    set glue_worst $slack
  }
}
lappend rows [list "$top glue" [expr {$total_cells - $unit_cells}] [format_slack $glue_worst]]
lappend rows [list total $total_cells [format_slack [worst_slack -max]]]

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
set estimate_slack unknown
set handle [open $out_dir/estimate.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {slack (-?[0-9.]+)} $line -> value]} {
    set estimate_slack [format %.0f $value]
    break
  }
}
close $handle

set seconds [expr {([clock milliseconds] - $start_ms) / 1000.0}]

set handle [open $out_dir/report.txt w]
puts $handle "Synthesis of $top ([join $defines {, }]), ASAP7 RVT slow corner, $threads threads"
puts $handle ""
puts $handle [format "%-18s %10s %18s" Unit Cells "Worst slack (ps)"]
foreach row $rows {
  puts $handle [format "%-18s %10d %18s" {*}$row]
}
puts $handle ""
puts $handle "Worst slack by the layout estimate: $estimate_slack ps"
puts $handle [format "Synthesis time: %.0f s" $seconds]
close $handle
