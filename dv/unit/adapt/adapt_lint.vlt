// ============================================================================
// adapt_lint.vlt
// Lint waivers of the adaptation unit build
// ============================================================================

`verilator_config

// The register file reads the rest of the map, and the unit build leaves it out
lint_off -rule UNUSEDPARAM -file "*/fr_regs_pkg.sv"
