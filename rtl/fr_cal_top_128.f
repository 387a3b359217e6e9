// ============================================================================
// fr_cal_top_128.f
// Calibration engine, product build, 128 symbols a clock
// ============================================================================

+define+FR_SYMBOLS=128

// Packages and wrappers
rtl/fr_pkg.sv
rtl/fr_cal_pkg.sv
rtl/fr_reset_sync.sv

// Registers
rtl/fr_cal_regs_pkg.sv
rtl/fr_cal_regs.sv

// Datapath and controller
rtl/fr_cal_sign.sv
rtl/fr_cal_correlate.sv
rtl/fr_cal_update.sv

// Top level
rtl/fr_cal_top.sv
