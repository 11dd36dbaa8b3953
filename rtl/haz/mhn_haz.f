rtl/haz/mhn_haz.sv
