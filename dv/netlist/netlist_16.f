// ============================================================================
// netlist_16.f
// Testbench sources for a 16-symbol netlist of fr_top
// ============================================================================

+define+FR_SYMBOLS=16

rtl/fr_pkg.sv

// The top-level testbench without the checkers that bind into the RTL's
// units, which the flattened netlist does not keep
+incdir+dv/tb
dv/tb/fr_tb_pkg.sv
dv/tb/fr_tb.sv
dv/netlist/fr_tb_reset.sv
