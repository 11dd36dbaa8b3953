rtl/snp/mhn_snp.sv
