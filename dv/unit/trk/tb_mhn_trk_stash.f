rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/common/mhn_rr_arb.sv
rtl/common/mhn_fifo.sv
-f rtl/trk/mhn_trk.f
dv/chk/mhn_rr_arb_chk.sv
dv/chk/mhn_fifo_chk.sv
dv/chk/mhn_haz_chk.sv
dv/chk/mhn_haz_prop.sv
dv/chk/mhn_trk_chk.sv
dv/unit/trk/tb_mhn_trk_stash.sv
