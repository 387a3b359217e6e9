// ============================================================================
// fr_fec_lint.vlt
// Lint waivers for Verilator, FEC decoder
// ============================================================================

`verilator_config

// Each synchronizer chain shifts as data and its last stage clears the flops
// behind it. The register slave takes the synchronized reset as its ready
// flag, and assertions disable on the resets
lint_off -rule SYNCASYNCNET

// The packages serve every unit, the testbench and the model, and each reads
// only its own part
lint_off -rule UNUSEDPARAM -file "*/fr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fr_fec_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fr_fec_alpha.svh"

// A FIFO overflow ends alignment inside the deskew, which counts it as an
// alignment loss, and the register map has no counter of its own for it
lint_off -rule UNUSEDSIGNAL -file "*/fr_fec_top.sv" -match "*'overflow'*"

// A slip reaches the counters through the lock loss raised with it
lint_off -rule UNUSEDSIGNAL -file "*/fr_fec_regs.sv" -match "*'lock_status'*"
