-f rtl/mhn_top.f
-f dv/chk/mhn_chk.f
-f dv/tb/tb_mhn_env.f
