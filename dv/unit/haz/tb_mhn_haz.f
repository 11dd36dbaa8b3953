rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/haz/mhn_haz.f
dv/chk/mhn_haz_chk.sv
dv/chk/mhn_haz_prop.sv
dv/unit/haz/tb_mhn_haz.sv
