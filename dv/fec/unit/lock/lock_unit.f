// ============================================================================
// lock_unit.f
// Marker lock unit testbench file list
// ============================================================================

+incdir+rtl

// Design
rtl/fr_fec_pkg.sv
rtl/fr_fec_lock.sv

// Testbench
dv/fec/unit/lock/tb_lock.sv
