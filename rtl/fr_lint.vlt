// ============================================================================
// fr_lint.vlt
// Lint waivers for Verilator
// ============================================================================

`verilator_config

// Each synchronizer chain shifts as data and its last stage clears the flops
// behind it. The register slave takes the synchronized reset as its ready
// flag, STATUS reads the datapath reset, and assertions disable on the resets
lint_off -rule SYNCASYNCNET

// Latencies and formats of the package are also read by the testbench
lint_off -rule UNUSEDPARAM -file "*/fr_pkg.sv"

// The settings travel with each word, and every unit reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*.sv" -match "*'in_cfg'*"

// The PRBS checker needs only the line code of the output word's mode
lint_off -rule UNUSEDSIGNAL -file "*/fr_top.sv" -match "*'rx_mode'*"
