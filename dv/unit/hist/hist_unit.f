// ============================================================================
// hist_unit.f
// Eye histogram unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_ram_1r1w.sv
rtl/fr_hist.sv

// Macro model
dv/macro/fakeregfile_128x64.v

// Testbench
dv/unit/hist/tb_hist.sv
