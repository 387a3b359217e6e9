// ============================================================================
// tb.f
// FEC top-level testbench sources
// ============================================================================

+incdir+dv/fec/tb
dv/fec/tb/fr_fec_tb_pkg.sv
dv/fec/tb/fr_fec_tb.sv
