// ============================================================================
// fr_cal_lint.vlt
// Lint waivers for Verilator, calibration engine
// ============================================================================

`verilator_config

// Assertions sample the asynchronous resets, and the register slave takes the
// synchronized reset as its ready flag
lint_off -rule SYNCASYNCNET

// The packages serve every unit, the testbench and the model, and each reads
// only its own part
lint_off -rule UNUSEDPARAM -file "*/fr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fr_cal_pkg.sv"
