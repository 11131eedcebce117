source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out_file $::env(REPORTS_DIR)/amu_signoff.rpt
set spef_file $::env(RESULTS_DIR)/6_final.spef

# PARASITICS
# The final stage extracts the routed design with OpenRCX. Without that file
# the figures would come from estimates, so the script stops instead.
if {![file exists $spef_file]} {
  error "no extracted parasitics in $spef_file"
}
set_propagated_clock [all_clocks]
read_spef $spef_file

set fh [open $out_file w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
                 -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $check paths at corner $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    set total 0.0
    set failing 0
    foreach path_end $paths {
      set slack [get_property $path_end slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    puts $fh [format "slack %s %s worst %.1f total %.1f endpoints %d failing %d" \
                $corner $check $worst $total [llength $paths] $failing]
  }
}

# ROUTED NETS
# A signal net with at least two pins counts as routed once it has a wire.
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $fh [format "nets signal %d unrouted %d" $signal_nets [llength $unrouted]]
foreach name [lrange $unrouted 0 19] {
  puts $fh "unrouted $name"
}

# CELLS AND AREA
# Fillers, tap cells and decaps are physical only and are not counted.
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr std_cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $fh [format "cells std %d macros %d area %.1f core %.1f utilization %.1f" \
            $std_cells $macros $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]
close $fh
puts "wrote $out_file"
