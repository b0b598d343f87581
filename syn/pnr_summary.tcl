# tclsh syn/pnr_summary.tcl RUN_FOLDER DESIGN
lassign $argv run design
set reports $run/reports/asap7/$design/base
set failures {}
set lines {}

proc read_lines {path} {
  if {![file exists $path]} {
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# router and final design rule checks
foreach {name file} {route_drc 5_route_drc.rpt final_drc signoff_drc.rpt} {
  if {![file exists $reports/$file]} {
    lappend lines "$name not_checked"
    lappend failures "$name not checked"
    continue
  }
  set count [regexp -all {violation type} [read_lines $reports/$file]]
  lappend lines "$name $count"
  if {$count > 0} {
    lappend failures "$name $count violations"
  }
}

# wiring faults (opens and dead ends)
if {[regexp {wiring_faults (\d+)} [read_lines $reports/wiring.txt] -> faults]} {
  lappend lines "wiring_faults $faults"
  if {$faults > 0} {
    lappend failures "$faults wiring faults"
  }
} else {
  lappend lines "wiring_faults not_checked"
  lappend failures "wiring not checked"
}

# setup and hold slack at each corner
set timing [read_lines $reports/signoff_timing.txt]
if {$timing eq ""} {
  lappend failures "timing not checked"
}
foreach line [split [string trim $timing] "\n"] {
  lassign $line corner check slack
  lappend lines "${corner}_${check}_slack $slack"
  if {$slack eq "none" || $slack < 0} {
    lappend failures "$corner $check slack $slack"
  }
}

set summary [open $run/summary.txt w]
puts $summary "design $design"
foreach line $lines {
  puts $summary $line
}
puts $summary "result [expr {[llength $failures] == 0 ? "pass" : "fail"}]"
close $summary
puts [string trim [read_lines $run/summary.txt]]

if {[llength $failures] > 0} {
  puts stderr "layout of $design fails: [join $failures {, }]"
  exit 1
}
