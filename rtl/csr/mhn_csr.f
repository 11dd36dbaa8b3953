rtl/csr/mhn_csr.sv
