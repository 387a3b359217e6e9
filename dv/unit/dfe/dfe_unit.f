// ============================================================================
// dfe_unit.f
// DFE unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_dfe_resolver.sv
rtl/fr_dfe.sv

// Testbench
dv/unit/dfe/tb_dfe_resolver.sv
dv/unit/dfe/tb_dfe_datapath.sv
dv/unit/dfe/tb_dfe.sv
