// ============================================================================
// fr_fec_cover.vlt
// Coverage settings of the FEC coverage builds
// ============================================================================

`verilator_config

// Only the RTL is measured. Line points in the benches and the macro model
// would slow every run and are never reported. The cover points of the
// benches are user points, which these lines leave on.
coverage_off -file "*dv/fec/tb/*"
coverage_off -file "*dv/fec/unit/*"
coverage_off -file "*dv/macro/*"
