`verilator_config
// ============================================================================
// coverage.vlt : Coverage scope of the Verilator builds
// ============================================================================

// Testbench and simulator library code are not counted; cover properties stay
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
