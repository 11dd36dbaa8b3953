# ============================================================================
# mhn_dir_inv.sby : Directory invariants by k-induction, and their reach
# ============================================================================

[tasks]
prove strengthen
reach short
deep_moves one_set

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 15
deep_moves: mode cover
deep_moves: depth 24

[engines]
prove: smtbmc bitwuzla
short: smtbmc yices
deep_moves: smtbmc yices

[script]
short: read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
deep_moves: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_DEEP -D MHN_FV_ONE_SET mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
prove: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_STRENGTHEN mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
prep -top mhn_dir_inv
one_set: memory_map
strengthen: memory_map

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
