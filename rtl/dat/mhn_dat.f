rtl/amo/mhn_amo.sv
rtl/dat/mhn_dat_lines.sv
rtl/dat/mhn_dat_intake.sv
rtl/dat/mhn_dat_read.sv
rtl/dat/mhn_dat_msg.sv
rtl/dat/mhn_dat_store.sv
rtl/dat/mhn_dat_send.sv
rtl/dat/mhn_dat_write.sv
rtl/dat/mhn_dat_amo.sv
rtl/dat/mhn_dat.sv
