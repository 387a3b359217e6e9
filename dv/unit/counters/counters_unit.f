// ============================================================================
// counters_unit.f
// Counters unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_counters.sv

// Testbench
dv/unit/counters/tb_counters.sv
