+define+MHN_CFG_PNR
-f dv/tb/tb_mhn.f
