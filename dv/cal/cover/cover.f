// ============================================================================
// cover.f
// Calibration cover points bound into the RTL
// ============================================================================

dv/cal/cover/fr_cal_cover.vlt
dv/cal/cover/fr_cal_cover_regs.sv
dv/cal/cover/fr_cal_cover_update.sv
dv/cal/cover/fr_cal_cover_bind.sv
