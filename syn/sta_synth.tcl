# Recovery and removal are not checked here because the reset net is not
# buffered before placement, so those checks would only report its fanout.
sta::set_recovery_removal_checks_enabled 0

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set out_dir $::env(REPORTS_DIR)
set corner WC
set path_count 20
set detail_count 5

# The unit is the first level of the instance name, flattened or not.
proc unit_of {name} {
  if {[regexp {^\\?([A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

proc tally {table_name key value} {
  upvar $table_name table
  if {![dict exists $table $key]} {
    dict set table $key [list 0 $value]
  }
  lassign [dict get $table $key] count worst
  dict set table $key [list [incr count] [expr {min($worst, $value)}]]
}

# SUMMARY
report_tns -max
report_checks -path_delay max -scenes $corner -group_path_count $path_count \
  -endpoint_path_count 1 -format end > $out_dir/synth_sta_endpoints.rpt
report_checks -path_delay max -scenes $corner -group_path_count $detail_count \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $out_dir/synth_sta_paths.rpt

# WORST ENDPOINTS BY UNIT
# Path ends are only valid until the next search, so these are read first.
set worst_ends [find_timing_paths -path_delay max -scenes $corner \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
puts [format "worst setup slack at %s: %.1f ps" $corner \
  [get_property [lindex $worst_ends 0] slack]]

set units [dict create]
foreach path_end $worst_ends {
  set pin [get_full_name [get_property $path_end endpoint]]
  dict lappend units [unit_of $pin] [format "%8.1f  %s" [get_property $path_end slack] $pin]
}

# WORST PATHS
set depth_lines {}
foreach path_end [lrange $worst_ends 0 [expr {$detail_count - 1}]] {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    set inst [get_full_name [get_cells -of_objects $pin]]
    if {[lindex $cells end] ne $inst} {
      lappend cells $inst
    }
  }
  # Drop the capturing flop, and the launching one unless the path starts at a port
  set cells [lrange $cells 0 end-1]
  if {![get_property [get_property $path_end startpoint] is_port]} {
    set cells [lrange $cells 1 end]
  }
  lappend depth_lines [format "slack %.1f  depth %d" [get_property $path_end slack] [llength $cells]]
  lappend depth_lines "  from [get_full_name [get_property $path_end startpoint]]"
  lappend depth_lines "  to   [get_full_name [get_property $path_end endpoint]]"
}

# ENDPOINTS BY UNIT
set failing [dict create]
set worst_by_unit [dict create]
set worst_path [dict create]
foreach path_end [find_timing_paths -path_delay max -scenes $corner -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 1e9] {
  set end_name [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end_name]
  set slack [get_property $path_end slack]
  if {![dict exists $worst_path $unit] || $slack < [lindex [dict get $worst_path $unit] 0]} {
    dict set worst_path $unit [list $slack \
      [get_full_name [get_property $path_end startpoint]] $end_name]
  }
  tally worst_by_unit $unit $slack
  if {$slack < 0} {
    tally failing $unit $slack
  }
}

set fh [open $out_dir/synth_sta_units.rpt w]
puts $fh "worst $path_count endpoints"
dict for {unit ends} $units {
  puts $fh "$unit ([llength $ends])"
  foreach line $ends {
    puts $fh "  $line"
  }
}
puts $fh [format "\n%-16s %9s %7s %9s" unit endpoints failing "worst ps"]
dict for {unit stats} $worst_by_unit {
  lassign $stats count worst
  set fail_count [expr {[dict exists $failing $unit] ? [lindex [dict get $failing $unit] 0] : 0}]
  puts $fh [format "%-16s %9d %7d %9.1f" $unit $count $fail_count $worst]
}
puts $fh "\nworst path by unit"
dict for {unit path} $worst_path {
  lassign $path slack start end
  puts $fh [format "%-16s %9.1f  %s -> %s" $unit $slack $start $end]
}
puts $fh "\nworst $detail_count paths"
puts $fh [join $depth_lines "\n"]
close $fh

# CELLS BY UNIT
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells_by_unit [dict create]
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set unit [unit_of [$inst getName]]
  if {[$master isBlock]} {
    dict incr macros $unit
  }
  if {![dict exists $cells_by_unit $unit]} {
    dict set cells_by_unit $unit [list 0 0.0]
  }
  lassign [dict get $cells_by_unit $unit] count total
  dict set cells_by_unit $unit [list [incr count] [expr {$total + $area}]]
}

set fh [open $out_dir/synth_sta_cells.rpt w]
puts $fh [format "%-16s %8s %12s %7s" unit cells "area (um2)" macros]
dict for {unit stats} $cells_by_unit {
  set macro_count [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : 0}]
  puts $fh [format "%-16s %8d %12.1f %7d" $unit {*}$stats $macro_count]
}
close $fh
