// ============================================================================
// fr_cal_cover.vlt
// Coverage settings of the calibration coverage builds
// ============================================================================

`verilator_config

// Only the RTL is measured. The cover points of this folder are user points,
// which these lines leave on.
coverage_off -file "*dv/cal/tb/*"
coverage_off -file "*dv/cal/unit/*"

// The checkers read only the signals that their points need
lint_off -rule UNUSEDSIGNAL -file "*dv/cal/cover/*"
