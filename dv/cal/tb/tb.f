// ============================================================================
// tb.f
// Calibration engine top-level testbench sources
// ============================================================================

+incdir+dv/cal/tb
dv/cal/tb/fr_cal_tb_pkg.sv
dv/cal/tb/fr_cal_tb.sv
