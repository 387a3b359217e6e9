// ============================================================================
// regs_unit.f
// FEC register unit testbench file list
// ============================================================================

+incdir+rtl

// Design
rtl/fr_pkg.sv
rtl/fr_fec_pkg.sv
rtl/fr_reset_sync.sv
rtl/fr_fec_regs_pkg.sv
rtl/fr_fec_counters.sv
rtl/fr_fec_regs_file.sv
rtl/fr_fec_regs.sv

// Testbench
dv/fec/unit/regs/tb_fec_regs.sv
