dv/chk/mhn_amo_chk.sv
dv/chk/mhn_axi_chk.sv
dv/chk/mhn_csr_chk.sv
dv/chk/mhn_dat_chk.sv
dv/chk/mhn_dat_prop.sv
dv/chk/mhn_dir_chk.sv
dv/chk/mhn_dir_prop.sv
dv/chk/mhn_vic_chk.sv
dv/chk/mhn_fifo_chk.sv
dv/chk/mhn_haz_chk.sv
dv/chk/mhn_haz_prop.sv
dv/chk/mhn_req_in_chk.sv
dv/chk/mhn_rr_arb_chk.sv
dv/chk/mhn_rst_sync_chk.sv
dv/chk/mhn_skid_chk.sv
dv/chk/mhn_snp_chk.sv
dv/chk/mhn_sp_ram_chk.sv
dv/chk/mhn_sp_ram_backdoor.sv
dv/chk/mhn_dir_row_backdoor.sv
dv/chk/mhn_top_chk.sv
dv/chk/mhn_trk_chk.sv
dv/chk/mhn_trk_ack_chk.sv
dv/chk/mhn_coh_chk.sv
dv/chk/mhn_cov_top.sv
dv/chk/mhn_cov_req.sv
dv/chk/mhn_cov_dir.sv
dv/chk/mhn_cov_amo.sv
dv/chk/mhn_cov_dat.sv
dv/chk/mhn_cov_rf_ram.sv
dv/chk/mhn_cov_stash.sv
