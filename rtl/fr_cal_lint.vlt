// ============================================================================
// fr_cal_lint.vlt
// Lint waivers for Verilator, calibration engine
// ============================================================================

`verilator_config

// Each synchronizer chain shifts as data and its last stage clears the flops
// behind it. The register slave takes the synchronized reset as its ready
// flag, STATUS reads the datapath reset, and assertions disable on the resets
lint_off -rule SYNCASYNCNET

// The packages serve every unit, the testbench and the model, and each reads
// only its own part
lint_off -rule UNUSEDPARAM -file "*/fr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fr_cal_pkg.sv"
