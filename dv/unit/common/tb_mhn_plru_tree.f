-f rtl/common.f
dv/unit/common/tb_mhn_plru_tree.sv
