// ============================================================================
// coverage.vlt : coverage instrumentation of the design files only
// ============================================================================
`verilator_config

// Testbenches, checkers and macro models
// Their covergroups stay in the data, because coverage_off only removes line
// and branch points.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/*_chk.sv"
coverage_off -file "*rtl/*_bind.sv"
coverage_off -file "*rtl/lib/macros/*"
coverage_off -file "*verilated_std.sv"
