# ============================================================================
# mhn_dir_move.sby : Directory moves and stash reach on the cut harness
# ============================================================================

[tasks]
deep_bounded
reach
reach_stash

[options]
deep_bounded: mode bmc
deep_bounded: depth 29
reach: mode cover
reach: depth 29
reach_stash: mode cover
reach_stash: depth 20

[engines]
deep_bounded: abc scleanup; scorr; dc2; bmc3
reach: smtbmc yices
reach_stash: smtbmc yices

# The reach task adds the move covers and the reach guide, and reach_stash
# the stash guide with the cover of a second operation after a purge.
# Registers without reset in the directory and in the tracker records start
# at zero, so that the unused line bits are constant from the first cycle.
[script]
deep_bounded: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_CUT mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc_cut.sv mhn_secded_dec_cut.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
reach: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_CUT -D MHN_FV_DEEP -D MHN_FV_CROSS -D MHN_FV_GUIDE mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc_cut.sv mhn_secded_dec_cut.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
reach_stash: read_slang -D MHN_CFG_PROOF -D SYNTHESIS -D MHN_FV_CUT -D MHN_FV_STASH_GUIDE mhn_pkg.sv mhn_flow_pkg.sv mhn_if_pkg.sv mhn_secded_pkg.sv mhn_sp_ram.sv mhn_secded_enc_cut.sv mhn_secded_dec_cut.sv mhn_plru_tree.sv mhn_fifo.sv mhn_dir_pkg.sv mhn_vic.sv mhn_dir_lookup.sv mhn_dir_update.sv mhn_dir_retire.sv mhn_dir.sv mhn_dir_inv.sv --top mhn_dir_inv
prep -top mhn_dir_inv
memory_map
setundef -zero -init mhn_dir_inv/w:u_dir.* mhn_dir_inv/w:trk_line* mhn_dir_inv/w:trk_opcode* mhn_dir_inv/w:trk_src*

[files]
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/common/mhn_secded_pkg.sv
rtl/common/mhn_sp_ram.sv
formal/mhn_secded_enc_cut.sv
formal/mhn_secded_dec_cut.sv
rtl/common/mhn_plru_tree.sv
rtl/common/mhn_fifo.sv
rtl/dir/mhn_dir_pkg.sv
rtl/vic/mhn_vic.sv
rtl/dir/mhn_dir_lookup.sv
rtl/dir/mhn_dir_update.sv
rtl/dir/mhn_dir_retire.sv
rtl/dir/mhn_dir.sv
formal/mhn_dir_inv.sv
