# ============================================================================
# mhn_dir_inv.sby : Directory invariants, bounded and by k-induction
# ============================================================================

[tasks]
prove
reach
deep_prove deep
deep_reach deep

[options]
prove: mode bmc
prove: depth 14
reach: mode cover
reach: depth 12
deep_prove: mode prove
deep_prove: depth 8
deep_reach: mode cover
deep_reach: depth 30

[engines]
~deep: smtbmc yices
deep_prove: smtbmc bitwuzla
deep_reach: btor btormc

[script]
~deep: read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
deep: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_DEEP -D MHN_FV_STRENGTHEN mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
prep -top mhn_dir_inv

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/common/mhn_secded_pkg.sv
rtl/common/mhn_sp_ram.sv
rtl/common/mhn_secded_enc.sv
rtl/common/mhn_secded_dec.sv
rtl/common/mhn_plru_tree.sv
rtl/common/mhn_fifo.sv
rtl/dir/mhn_dir_pkg.sv
rtl/vic/mhn_vic.sv
rtl/dir/mhn_dir_lookup.sv
rtl/dir/mhn_dir_update.sv
rtl/dir/mhn_dir_retire.sv
rtl/dir/mhn_dir.sv
formal/mhn_dir_inv.sv
