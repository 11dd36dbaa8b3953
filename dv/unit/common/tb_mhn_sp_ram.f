-f rtl/common.f
dv/chk/mhn_sp_ram_chk.sv
dv/chk/mhn_sp_ram_backdoor.sv
dv/unit/common/tb_mhn_sp_ram.sv
