rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/csr/mhn_csr.f
dv/chk/mhn_csr_chk.sv
dv/unit/csr/tb_mhn_csr.sv
