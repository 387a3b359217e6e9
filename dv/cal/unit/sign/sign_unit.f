// ============================================================================
// sign_unit.f
// Sign detector and correlator unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_cal_pkg.sv
rtl/fr_cal_sign.sv
rtl/fr_cal_correlate.sv

// Testbench
dv/cal/unit/sign/tb_cal_sign.sv
