rtl/snp/mhn_snp_offer.sv
rtl/snp/mhn_snp.sv
