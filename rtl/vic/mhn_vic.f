rtl/dir/mhn_dir_pkg.sv
rtl/vic/mhn_vic.sv
