// ============================================================================
// netlist_128.f
// Testbench sources for a 128-symbol netlist of fr_cal_top
// ============================================================================

+define+FR_SYMBOLS=128

rtl/fr_pkg.sv
rtl/fr_cal_pkg.sv

// The top-level and reset testbenches bind no checker into the RTL, so they
// take the netlist in place of the RTL as they are.
+incdir+dv/cal/tb
dv/cal/tb/fr_cal_tb_pkg.sv
dv/cal/tb/fr_cal_tb.sv
dv/cal/netlist/fr_cal_tb_reset.sv
