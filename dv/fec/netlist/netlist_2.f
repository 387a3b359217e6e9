// ============================================================================
// netlist_2.f
// Testbench sources for a two-lane netlist of fr_fec_top
// ============================================================================

+define+FR_FEC_LANES=2
+incdir+rtl

rtl/fr_pkg.sv
rtl/fr_fec_pkg.sv

// The top-level and reset testbenches bind no checker into the RTL, so they
// take the netlist in place of the RTL as they are.
+incdir+dv/fec/tb
dv/fec/tb/fr_fec_tb_pkg.sv
dv/fec/tb/fr_fec_tb.sv
dv/fec/netlist/fr_fec_tb_reset.sv
