-f rtl/common.f
dv/chk/mhn_rst_sync_chk.sv
dv/unit/common/tb_mhn_rst_sync.sv
