rtl/csr/mhn_csr_regs_pkg.sv
rtl/csr/mhn_csr.sv
