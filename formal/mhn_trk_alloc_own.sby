# ============================================================================
# mhn_trk_alloc_own.sby : Tracker allocation by the intake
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
read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_fifo.sv mhn_req_in.sv mhn_trk_alloc_own.sv --top mhn_trk_alloc_own
prep -top mhn_trk_alloc_own

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/common/mhn_fifo.sv
rtl/req_in/mhn_req_in.sv
formal/mhn_trk_alloc_own.sv
