// ============================================================================
// mlse_unit_16.f
// Layout size for the MLSE unit testbench
// ============================================================================

+define+FR_SYMBOLS=16
