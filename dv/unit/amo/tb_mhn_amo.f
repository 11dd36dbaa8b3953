rtl/mhn_pkg.sv
-f rtl/common.f
-f rtl/amo/mhn_amo.f
dv/chk/mhn_amo_chk.sv
dv/unit/amo/tb_mhn_amo.sv
