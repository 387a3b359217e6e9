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
# Every port but the clock gets a fifth of the period (482 ps). The AFE demux,
# the FEC and the APB fabric register the signals on their own side, so this
# covers their clock-to-output time and the wire to the block, and leaves the
# first and last stage inside the block most of a cycle.
set port_delay [expr {0.2 * $clock_period}]

set_input_delay $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay $port_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# rst_n reaches only the asynchronous pins of the reset synchronizers.
set_false_path -from [get_ports rst_n]

# The reset nets stay unbuffered until placement, so recovery and removal
# checks are cut and only data pins are timed. Set FR_RESET_TREE to 1 once the
# reset nets are buffered to time the reset pins too.
if {![info exists ::env(FR_RESET_TREE)] || $::env(FR_RESET_TREE) != 1} {
  set_false_path -to [all_registers -async_pins]
}
