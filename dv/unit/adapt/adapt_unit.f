// ============================================================================
// adapt_unit.f
// Adaptation unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_regs_pkg.sv
rtl/fr_delay.sv
rtl/fr_adapt.sv

// Testbench
dv/unit/adapt/tb_adapt.sv
