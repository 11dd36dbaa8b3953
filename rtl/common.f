rtl/common/mhn_secded_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/mhn_sp_ram.sv
rtl/common/mhn_rf_ram.sv
rtl/common/mhn_secded_enc.sv
rtl/common/mhn_secded_dec.sv
rtl/common/mhn_plru_tree.sv
rtl/common/mhn_rr_arb.sv
rtl/common/mhn_fifo.sv
rtl/common/mhn_skid.sv
rtl/common/mhn_rst_sync.sv
