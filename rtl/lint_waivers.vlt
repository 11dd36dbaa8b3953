`verilator_config
// ============================================================================
// lint_waivers.vlt : Lint waivers of the whole design
// ============================================================================

// Constants of the victim directory, back-invalidation and atomic paths are
// declared with the other shared types, but nothing reads them until those
// units are built.
lint_off -rule UNUSEDPARAM -file "*mhn_pkg.sv"
