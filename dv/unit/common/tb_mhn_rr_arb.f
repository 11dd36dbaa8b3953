-f rtl/common.f
dv/chk/mhn_rr_arb_chk.sv
dv/unit/common/tb_mhn_rr_arb.sv
