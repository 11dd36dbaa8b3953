+define+MHN_CFG_PNR
+incdir+dv/env
+incdir+dv/tests
rtl/mhn_pkg.sv
rtl/mhn_flow_pkg.sv
rtl/mhn_if_pkg.sv
-f build/pnr/gate/netlist.f
dv/env/mhn_port_if.sv
dv/env/mhn_env_pkg.sv
dv/tests/mhn_tests_pkg.sv
dv/gate/tb_mhn_gate_traffic.sv
