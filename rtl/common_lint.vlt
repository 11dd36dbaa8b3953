`verilator_config
// ============================================================================
// common_lint.vlt : Lint waivers used only while rtl/mhn_top.f is missing
// ============================================================================

// The common cells are linted side by side before the top level exists, so
// each cell is a top module of its own.
lint_off -rule MULTITOP

// Until the units exist, nothing reads most constants of the package.
lint_off -rule UNUSEDPARAM -file "*mhn_pkg.sv"
