rtl/dat/mhn_dat.sv
