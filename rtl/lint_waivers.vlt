`verilator_config
// ============================================================================
// lint_waivers.vlt : Lint waivers of the whole design
// ============================================================================

// Bank select width and rows per bank of the banked directory. The directory
// of this build is not banked yet, so nothing reads them.
lint_off -rule UNUSEDPARAM -file "*mhn_pkg.sv" -match "*'DIR_BANK_W'"
lint_off -rule UNUSEDPARAM -file "*mhn_pkg.sv" -match "*'DIR_BANK_ROWS'"
