// ============================================================================
// fr_lint.vlt
// Lint waivers for Verilator
// ============================================================================

`verilator_config

// Assertions disable on the asynchronous reset, which is also a data input
lint_off -rule SYNCASYNCNET

// Latencies and formats of the package are also read by the testbench
lint_off -rule UNUSEDPARAM -file "*/fr_pkg.sv"

// The settings travel with each word, and every unit reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*.sv" -match "*'in_cfg'*"

// The PRBS checker needs only the line code of the output word's mode
lint_off -rule UNUSEDSIGNAL -file "*/fr_top.sv" -match "*'rx_mode'*"
