# ============================================================================
# fr_top.sdc
# Timing constraints for the Finfoot-RX top level
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# 415.04 MHz, in the picoseconds of the ASAP7 libraries
set clock_period 2409

create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The far side of every port (the AFE demux, the FEC, the APB fabric) is a
# register on the same clock. The largest delay, a fifth of the period
# (482 ps), covers its clock-to-output time at the slow corner and the wire to
# the block, and leaves the first and last stage inside the block most of a
# cycle. The smallest input delay is the least clock-to-output time of
# DFFHQNx1_ASAP7_75t_R at the fast corner (32.2 ps), and the smallest output
# delay is minus its largest hold time at either corner (69.2 ps at the slow
# corner), so that a port's hold check sees the far register.
set port_delay_max  [expr {0.2 * $clock_period}]
set input_delay_min 32
set output_delay_min -70

set_input_delay -max $port_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# rst_n is asynchronous to clk and reaches only the clears of the system reset
# synchronizer, whose chain retimes the release. A path from it through those
# clears carries the assertion, which clears every flop behind it at once, so
# no path from rst_n is timed. Every other reset path is timed, the datapath
# reset from its register through both synchronizers and the clear arcs of the
# flops included.
set reset_sync_clears [get_pins -quiet {u_sys_reset.chain*/RESETN}]
set_false_path -from [get_ports rst_n] -to $reset_sync_clears
set_false_path -from [get_ports rst_n] -through $reset_sync_clears

# The reset nets stay unbuffered until placement, so recovery and removal
# checks are cut and only data pins are timed. Set FR_RESET_TREE to 1 once the
# reset nets are buffered to time the reset pins too.
if {![info exists ::env(FR_RESET_TREE)] || $::env(FR_RESET_TREE) != 1} {
  set_false_path -to [all_registers -async_pins]
}
