rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/snp/mhn_snp.f
dv/chk/mhn_rr_arb_chk.sv
dv/chk/mhn_snp_chk.sv
dv/unit/snp/tb_mhn_snp.sv
