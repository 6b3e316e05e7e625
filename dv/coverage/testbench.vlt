// ============================================================================
// testbench.vlt : no coverage counters in testbench code
// ============================================================================

`verilator_config

// Bus models and scoreboards are not design code, and their line counters
// cost build and run time. The bound checkers keep theirs, because they
// hold the cover points.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
