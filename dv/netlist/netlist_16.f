// ============================================================================
// netlist_16.f
// Testbench sources for a 16-symbol netlist of fr_top
// ============================================================================

+define+FR_SYMBOLS=16

rtl/fr_pkg.sv
-f dv/tb/tb.f
dv/netlist/fr_tb_reset.sv
