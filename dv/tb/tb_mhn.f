-f rtl/mhn_top.f
-f dv/chk/mhn_chk.f
dv/chk/mhn_trk_perf.sv
dv/chk/mhn_vic_perf.sv
-f dv/tb/tb_mhn_env.f
