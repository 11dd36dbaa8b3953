rtl/axi/mhn_axi.sv
