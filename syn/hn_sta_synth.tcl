# Recovery and removal are not checked here because the reset net is not
# buffered before placement, so those checks would only report its fanout.
sta::set_recovery_removal_checks_enabled 0

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set out_dir $::env(REPORTS_DIR)
set corner WC
set margin 94
set path_count 20
set detail_count 5

# The unit is the first level of the instance name, flattened or not, and the
# part the second level.
proc unit_of {name} {
  if {[regexp {^\\?([A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

proc part_of {name} {
  if {[regexp {^\\?([A-Za-z0-9_]+)[./]\\?([A-Za-z0-9_]+(\\?\[[0-9]+\\?\])*)[./]} $name -> unit part]} {
    return "$unit/[string map {\\ {}} $part]"
  }
  return [unit_of $name]
}

proc pin_or_port {name} {
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 0} {
    set pin [get_ports -quiet $name]
  }
  return $pin
}

# SUMMARY
report_tns -max
report_checks -path_delay max -scenes $corner -group_path_count $path_count \
  -endpoint_path_count 1 -format end > $out_dir/synth_sta_endpoints.rpt
report_checks -path_delay max -scenes $corner -group_path_count $detail_count \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $out_dir/synth_sta_paths.rpt

# ENDPOINTS BY UNIT
# Path ends are only valid until the next search, so every field is copied
# out in this one pass.
set endpoints [dict create]
set under_margin [dict create]
set worst_path [dict create]
set worst_part [dict create]
set margin_lines {}
set worst_slack 1e9
foreach path_end [find_timing_paths -path_delay max -scenes $corner -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 1e9] {
  set end_name [get_full_name [get_property $path_end endpoint]]
  set start_name [get_full_name [get_property $path_end startpoint]]
  set slack [get_property $path_end slack]
  set unit [unit_of $end_name]
  set part [part_of $end_name]
  set worst_slack [expr {min($worst_slack, $slack)}]

  dict incr endpoints $unit
  if {$slack < $margin} {
    dict incr under_margin $unit
    lappend margin_lines [list $slack $start_name $end_name]
  }
  if {![dict exists $worst_path $unit] || $slack < [lindex [dict get $worst_path $unit] 0]} {
    dict set worst_path $unit [list $slack $start_name $end_name]
  }
  if {![dict exists $worst_part $part] || $slack < [lindex [dict get $worst_part $part] 0]} {
    dict set worst_part $part [list $slack $start_name $end_name]
  }
}
puts [format "worst setup slack at %s: %.1f ps" $corner $worst_slack]

set fh [open $out_dir/synth_sta_units.rpt w]
puts $fh [format "%-16s %9s %9s %9s  %s" unit endpoints "< $margin" "worst ps" "worst path"]
dict for {unit path} $worst_path {
  lassign $path slack start end
  set low [expr {[dict exists $under_margin $unit] ? [dict get $under_margin $unit] : 0}]
  puts $fh [format "%-16s %9d %9d %9.1f  %s -> %s" $unit [dict get $endpoints $unit] $low \
    $slack $start $end]
}
puts $fh "\nworst path by part"
foreach part [lsort [dict keys $worst_part]] {
  lassign [dict get $worst_part $part] slack start end
  puts $fh [format "%-32s %9.1f  %s -> %s" $part $slack $start $end]
}
puts $fh "\nendpoints under $margin ps ([llength $margin_lines])"
foreach line [lsort -real -index 0 $margin_lines] {
  lassign $line slack start end
  puts $fh [format "%9.1f  %s -> %s" $slack $start $end]
}
close $fh

# WORST PATH OF EACH UNIT
set fh [open $out_dir/synth_sta_unit_paths.rpt w]
close $fh
dict for {unit path} $worst_path {
  lassign $path slack start end
  set end_pin [pin_or_port $end]
  if {[llength $end_pin] == 0} {
    continue
  }
  report_checks -path_delay max -scenes $corner -to $end_pin -fields {fanout} -digits 1 \
    >> $out_dir/synth_sta_unit_paths.rpt
}

# CELLS, MACROS AND FLOPS BY UNIT
set flops [dict create]
foreach cell [all_registers -cells -edge_triggered] {
  if {![string match fake* [get_property $cell ref_name]]} {
    dict incr flops [unit_of [get_full_name $cell]]
  }
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells_by_unit [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set unit [unit_of [$inst getName]]
  if {![dict exists $cells_by_unit $unit]} {
    dict set cells_by_unit $unit [list 0 0.0 0]
  }
  lassign [dict get $cells_by_unit $unit] count total macro_count
  if {[$master isBlock]} {
    incr macro_count
  }
  dict set cells_by_unit $unit [list [incr count] [expr {$total + $area}] $macro_count]
}

set fh [open $out_dir/synth_sta_cells.rpt w]
puts $fh [format "%-16s %8s %12s %7s %7s" unit cells "area (um2)" macros flops]
set sums {0 0.0 0 0}
dict for {unit stats} $cells_by_unit {
  set flop_count [expr {[dict exists $flops $unit] ? [dict get $flops $unit] : 0}]
  lappend stats $flop_count
  puts $fh [format "%-16s %8d %12.1f %7d %7d" $unit {*}$stats]
  set sums [lmap sum $sums value $stats {expr {$sum + $value}}]
}
puts $fh [format "%-16s %8d %12.1f %7d %7d" total {*}$sums]
close $fh
