# setup and hold at each corner, on the parasitics of the final step
set report_file $::env(REPORTS_DIR)/signoff_timing.rpt
file delete -force $report_file
set summary [open $::env(REPORTS_DIR)/signoff_timing.txt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} >> $report_file
    # worst of the path groups
    set slack none
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set path_slack [get_property $path slack]
      if {$slack eq "none" || $path_slack < $slack} {
        set slack $path_slack
      }
    }
    if {$slack ne "none"} {
      set slack [format %.1f $slack]
    }
    puts $summary "$corner $check $slack"
  }
}
close $summary

# design rules of the finished layout, fill included
drt::check_drc -output_file $::env(REPORTS_DIR)/signoff_drc.rpt

# cells and macros of the finished layout, without fill and taps
set cells 0
set macros 0
set area 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}
      || [$master isFiller]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set microns [[ord::get_db_block] getDbUnitsPerMicron]
set summary [open $::env(REPORTS_DIR)/signoff_cells.txt w]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "area [format %.1f [expr {double($area) / $microns / $microns}]]"
close $summary
