-f rtl/common.f
dv/chk/mhn_skid_chk.sv
dv/unit/common/tb_mhn_skid.sv
