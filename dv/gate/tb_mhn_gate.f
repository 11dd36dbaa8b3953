+define+MHN_CFG_PNR
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f build/pnr/gate/netlist.f
dv/gate/tb_mhn_gate.sv
