rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/req_in/mhn_req_in.f
dv/chk/mhn_fifo_chk.sv
dv/chk/mhn_req_in_chk.sv
dv/chk/mhn_cov_req.sv
dv/unit/req_in/tb_mhn_req_in.sv
