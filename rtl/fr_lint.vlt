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

// The adaptation, histogram and LEVEL registers stay unmapped until their units
// are built, so their offsets and fields are not read yet
lint_off -rule UNUSEDPARAM -file "*/fr_regs_pkg.sv" -match "*'LEVEL_OFFSET'*"
lint_off -rule UNUSEDPARAM -file "*/fr_regs_pkg.sv" -match "*'ADAPT_CTRL_OFFSET'*"
lint_off -rule UNUSEDPARAM -file "*/fr_regs_pkg.sv" -match "*'ADAPT_STEP_OFFSET'*"
lint_off -rule UNUSEDPARAM -file "*/fr_regs_pkg.sv" -match "*'LIVE_*"
lint_off -rule UNUSEDPARAM -file "*/fr_regs_pkg.sv" -match "*'HIST_*"

