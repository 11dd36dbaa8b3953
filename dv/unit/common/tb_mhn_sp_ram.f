-f rtl/common.f
dv/chk/mhn_sp_ram_chk.sv
dv/unit/common/tb_mhn_sp_ram.sv
