rtl/binv/mhn_binv.sv
