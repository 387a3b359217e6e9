// ============================================================================
// regs_unit.f
// Calibration register unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_cal_pkg.sv
rtl/fr_reset_sync.sv
rtl/fr_cal_regs_pkg.sv
rtl/fr_cal_regs.sv

// Testbench
dv/cal/unit/regs/tb_cal_regs.sv
