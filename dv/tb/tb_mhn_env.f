+incdir+dv/env
+incdir+dv/tests
dv/env/mhn_port_if.sv
dv/env/mhn_env_pkg.sv
dv/tests/mhn_tests_pkg.sv
dv/env/mhn_dir_backdoor.sv
dv/tb/tb_mhn.sv
