rtl/amo/mhn_amo.sv
