rtl/mhn_pkg.sv
rtl/trk/mhn_trk_ack.sv
dv/chk/mhn_trk_ack_chk.sv
dv/unit/ack/tb_mhn_trk_ack.sv
