rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/axi/mhn_axi.f
dv/chk/mhn_fifo_chk.sv
dv/chk/mhn_axi_chk.sv
dv/unit/axi/tb_mhn_axi.sv
