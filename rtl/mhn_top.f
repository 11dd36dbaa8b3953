rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/req_in/mhn_req_in.f
-f rtl/trk/mhn_trk.f
-f rtl/dir/mhn_dir.f
-f rtl/snp/mhn_snp.f
-f rtl/dat/mhn_dat.f
-f rtl/axi/mhn_axi.f
-f rtl/csr/mhn_csr.f
rtl/top/mhn_top.sv
