rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/amo/mhn_amo.f
dv/chk/mhn_amo_chk.sv
dv/chk/mhn_cov_amo.sv
dv/unit/amo/tb_mhn_amo.sv
