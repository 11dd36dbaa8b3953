# ============================================================================
# mhn_dat_lines_own.sby : Data buffer line ownership and memory writes
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_dat_lines.sv mhn_dat_lines_own.sv --top mhn_dat_lines_own
prep -top mhn_dat_lines_own

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/dat/mhn_dat_lines.sv
formal/mhn_dat_lines_own.sv
