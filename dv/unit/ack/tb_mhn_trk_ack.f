rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
rtl/trk/mhn_trk_ack.sv
dv/chk/mhn_trk_ack_chk.sv
dv/unit/ack/tb_mhn_trk_ack.sv
