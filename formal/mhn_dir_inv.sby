# ============================================================================
# mhn_dir_inv.sby : Directory invariants by k-induction, and their reach
# ============================================================================

[tasks]
prove strengthen
reach short
moves guide
deep_cross guide cross
deep_reach cross

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 12
moves: mode cover
moves: depth 24
deep_cross: mode cover
deep_cross: depth 32
deep_reach: mode cover
deep_reach: depth 30

[engines]
prove: smtbmc bitwuzla
short: smtbmc yices
moves: smtbmc yices
deep_cross: smtbmc yices
deep_reach: btor btormc

[script]
short: read_slang -D MHN_CFG_PROOF -D SYNTHESIS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
moves: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_DEEP -D MHN_FV_GUIDE mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
prove: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_STRENGTHEN mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
deep_cross: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_DEEP -D MHN_FV_GUIDE -D MHN_FV_CROSS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
deep_reach: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_DEEP -D MHN_FV_CROSS mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
prep -top mhn_dir_inv
guide: memory_map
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
