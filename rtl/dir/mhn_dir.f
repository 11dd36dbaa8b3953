rtl/dir/mhn_dir_pkg.sv
rtl/dir/mhn_dir_lookup.sv
rtl/dir/mhn_dir_update.sv
rtl/dir/mhn_dir_retire.sv
rtl/vic/mhn_vic.sv
rtl/dir/mhn_dir.sv
