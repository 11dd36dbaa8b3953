+define+MHN_CFG_PNR
-f dv/unit/dir/tb_mhn_dir.f
