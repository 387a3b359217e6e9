// ============================================================================
// tb.f
// Top-level testbench sources
// ============================================================================

+incdir+dv/tb
dv/tb/fr_tb_pkg.sv
dv/tb/fr_tb.sv

// Checkers of the proofs, bound into the design
dv/formal/hist/hist_checker.sv
dv/formal/ingress/ingress_checker.sv
dv/formal/fr_checker_bind.sv
