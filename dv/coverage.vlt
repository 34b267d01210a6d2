// ============================================================================
// coverage.vlt : line and branch points in the RTL only
// ============================================================================

`verilator_config

// Testbenches, models and the tool's own library. Cover properties and
// covergroups keep their points, because this only stops line and branch
// points.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
