# ============================================================================
# mhn_binv_own.sby : Back-invalidation slot ownership
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 8

[engines]
smtbmc yices

[script]
read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_rr_arb.sv mhn_binv.sv mhn_binv_own.sv --top mhn_binv_own
prep -top mhn_binv_own

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/common/mhn_rr_arb.sv
rtl/binv/mhn_binv.sv
formal/mhn_binv_own.sv
