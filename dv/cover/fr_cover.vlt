// ============================================================================
// fr_cover.vlt
// Coverage and lint settings of the coverage builds
// ============================================================================

`verilator_config

// Only the RTL and the cover points are measured. Line points in the
// testbenches would slow the builds and are never reported.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/macro/*"
coverage_off -file "*dv/formal/*"

// The checkers read only the signals that their points need
lint_off -rule UNUSEDSIGNAL -file "*dv/cover/*"
