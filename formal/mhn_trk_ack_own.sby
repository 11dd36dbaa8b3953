# ============================================================================
# mhn_trk_ack_own.sby : CompAck entry ownership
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
read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_trk_ack.sv mhn_trk_ack_own.sv --top mhn_trk_ack_own
prep -top mhn_trk_ack_own

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/trk/mhn_trk_ack.sv
formal/mhn_trk_ack_own.sv
