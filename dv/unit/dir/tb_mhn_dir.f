rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f rtl/common.f
-f rtl/dir/mhn_dir.f
-f rtl/csr/mhn_csr.f
dv/chk/mhn_sp_ram_chk.sv
dv/chk/mhn_sp_ram_backdoor.sv
dv/chk/mhn_dir_row_backdoor.sv
dv/chk/mhn_dir_chk.sv
dv/chk/mhn_dir_prop.sv
dv/chk/mhn_vic_chk.sv
dv/chk/mhn_cov_dir.sv
+incdir+dv/unit/dir
dv/unit/dir/tb_mhn_dir.sv
