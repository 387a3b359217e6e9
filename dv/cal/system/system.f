// ============================================================================
// system.f
// Coexistence testbench sources
// ============================================================================

dv/cal/system/tb_cal_system.sv
