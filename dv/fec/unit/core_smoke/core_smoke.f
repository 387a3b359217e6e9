// ============================================================================
// core_smoke.f
// Decoder core smoke test file list
// ============================================================================

// Design
+incdir+rtl
rtl/fr_fec_pkg.sv
rtl/fr_fec_syndrome.sv
rtl/fr_fec_kes_engine.sv
rtl/fr_fec_kes.sv
rtl/fr_fec_chien.sv

// Testbench
dv/fec/unit/core_smoke/tb_core_smoke.sv
dv/fec/unit/core_smoke/core_smoke_dpi.c
