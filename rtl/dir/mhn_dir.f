-f rtl/vic/mhn_vic.f
rtl/dir/mhn_dir_lookup.sv
rtl/dir/mhn_dir_update.sv
rtl/dir/mhn_dir_retire.sv
rtl/dir/mhn_dir.sv
