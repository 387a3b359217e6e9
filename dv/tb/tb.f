// ============================================================================
// tb.f
// Top-level testbench sources
// ============================================================================

+incdir+dv/tb
dv/tb/fr_tb_pkg.sv
dv/tb/fr_tb.sv
