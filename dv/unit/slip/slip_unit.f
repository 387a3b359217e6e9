// ============================================================================
// slip_unit.f
// Slip stage unit testbench file list
// ============================================================================

// Design
rtl/fr_pkg.sv
rtl/fr_ingress_align.sv

// Harness and checker of the proof
dv/formal/slip/slip_checker.sv
dv/formal/slip/slip_formal.sv

// Testbench
dv/unit/slip/tb_slip.sv
