// ============================================================================
// update_unit.f
// Calibration update unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_cal_pkg.sv
rtl/fr_cal_update.sv

// Testbench
dv/cal/unit/update/tb_update.sv
