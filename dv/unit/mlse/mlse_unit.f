// ============================================================================
// mlse_unit.f
// MLSE unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_mlse_line.sv
rtl/fr_mlse_acs.sv
rtl/fr_mlse_block.sv
rtl/fr_mlse.sv

// Testbench
dv/unit/mlse/tb_mlse.sv
