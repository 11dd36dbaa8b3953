-f rtl/common.f
dv/chk/mhn_fifo_chk.sv
dv/unit/common/tb_mhn_fifo.sv
