rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/dat/mhn_dat.f
dv/chk/mhn_fifo_chk.sv
dv/chk/mhn_rr_arb_chk.sv
dv/chk/mhn_skid_chk.sv
dv/chk/mhn_dat_chk.sv
dv/chk/mhn_dat_prop.sv
dv/chk/mhn_amo_chk.sv
dv/chk/mhn_cov_amo.sv
dv/chk/mhn_cov_dat.sv
dv/chk/mhn_cov_rf_ram.sv
dv/unit/dat/tb_mhn_dat.sv
