// ============================================================================
// gearbox_unit.f
// Gearbox unit testbench file list
// ============================================================================

+incdir+rtl

// Design
rtl/fr_fec_pkg.sv
rtl/fr_fec_gearbox.sv

// Testbench
dv/fec/unit/gearbox/tb_gearbox.sv
