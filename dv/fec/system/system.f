// ============================================================================
// system.f
// System testbench sources
// ============================================================================

dv/fec/system/tb_fec_system.sv
