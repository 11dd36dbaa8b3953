# ============================================================================
# flop_stat.tcl : Yosys flip-flop count per unit instance
# ============================================================================

# Run as: yosys -c syn/flop_stat.tcl, with the environment variables
# FLOP_STAT_TOP, FLOP_STAT_LIST (a file list), FLOP_STAT_DEFINES (names
# separated by spaces, may be empty) and FLOP_STAT_OUT (a folder).

yosys -import
package require json

set top      $::env(FLOP_STAT_TOP)
set filelist $::env(FLOP_STAT_LIST)
set defines  $::env(FLOP_STAT_DEFINES)
set out      $::env(FLOP_STAT_OUT)

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------

# The macro models hold only ports under SYNTHESIS, and they must stay boxes
# so that nothing behind their outputs is removed as constant
set options [list -D SYNTHESIS --top $top --keep-hierarchy --empty-blackboxes -f $filelist]
foreach name $defines {
  lappend options -D $name
}
read_slang {*}$options
hierarchy -top $top

# ----------------------------------------------------------------------------
# Units kept, everything below them flattened
# ----------------------------------------------------------------------------

proc read_json_file {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return [json::json2dict $text]
}

select -module $top
write_json -selected $out/top_cells.json
select -clear
set top_design [read_json_file $out/top_cells.json]
set top_cells [dict get $top_design modules $top cells]

set unit_modules {}
dict for {instance cell} $top_cells {
  set type [dict get $cell type]
  if {[string match {$*} $type] || [string match fakeram7_* $type] ||
      [string match fakeregfile_* $type]} {
    continue
  }
  # Counts are kept per module, so a unit must appear once in the top
  if {[dict exists $unit_modules $type]} {
    error "module $type has more than one instance in $top"
  }
  dict set unit_modules $type $instance
}
foreach module [dict keys $unit_modules] {
  setattr -mod -set keep_hierarchy 1 $module
}

synth -top $top -flatten -noabc

# ----------------------------------------------------------------------------
# Count
# ----------------------------------------------------------------------------

tee -q -o $out/stat.json stat -json
tee -q -o $out/stat.txt stat
set statistics [read_json_file $out/stat.json]

proc count_flops {module_stat} {
  set count 0
  dict for {type number} [dict get $module_stat num_cells_by_type] {
    if {[string match {$_*DFF*} $type]} {
      incr count $number
    }
  }
  return $count
}

set rows {}
set total 0
dict for {module module_stat} [dict get $statistics modules] {
  set name [string trimleft $module "\\"]
  set count [count_flops $module_stat]
  if {$name eq $top} {
    set instance "(top)"
  } elseif {[dict exists $unit_modules $name]} {
    set instance [dict get $unit_modules $name]
  } else {
    error "module $name is neither the top nor a unit"
  }
  if {$count > 0} {
    lappend rows [list $instance $count]
  }
  incr total $count
}

set channel [open $out/flops.txt w]
puts $channel [format "%-32s %8s" instance flops]
foreach row [lsort -index 0 $rows] {
  puts $channel [format "%-32s %8d" {*}$row]
}
puts $channel [format "%-32s %8d" total $total]
close $channel
