# ============================================================================
# mhn_haz_order.sby : Same-line order of mhn_haz
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 8

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_haz.sv mhn_haz_order.sv --top mhn_haz_order
prep -top mhn_haz_order

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/haz/mhn_haz.sv
formal/mhn_haz_order.sv
