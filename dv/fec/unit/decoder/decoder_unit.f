// ============================================================================
// decoder_unit.f
// FEC decoder core unit testbench file list
// ============================================================================

+incdir+rtl

// Design
rtl/fr_fec_pkg.sv
rtl/fr_ram_1r1w.sv
rtl/fr_fec_syndrome.sv
rtl/fr_fec_kes_engine.sv
rtl/fr_fec_kes.sv
rtl/fr_fec_chien.sv
rtl/fr_fec_correct.sv

// Macro model
dv/macro/fakeregfile_128x64.v

// Testbench
dv/fec/unit/decoder/tb_fec_decoder.sv
