// ============================================================================
// deskew_unit.f
// Deskew unit testbench file list
// ============================================================================

+incdir+rtl

// Design
rtl/fr_fec_pkg.sv
rtl/fr_ram_1r1w.sv
rtl/fr_fec_deskew_fifo.sv
rtl/fr_fec_align_ctrl.sv
rtl/fr_fec_deskew_shift.sv
rtl/fr_fec_deskew_core.sv
rtl/fr_fec_deskew.sv
dv/macro/fakeregfile_128x64.v

// Testbench
dv/fec/unit/deskew/tb_deskew.sv
