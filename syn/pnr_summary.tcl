# tclsh syn/pnr_summary.tcl PNR_FOLDER UNIT...

set columns {routed route_drc final_drc wiring_faults
  WC_setup_slack WC_hold_slack BC_setup_slack BC_hold_slack cells macros area}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc is_number {word} {
  return [string is double -strict $word]
}

# Each reader returns the value, or raises an error that names what is wrong.
proc flow_status {run} {
  if {![file exists $run/flow.status]} {
    error "no flow.status"
  }
  set status [string trim [read_text $run/flow.status]]
  if {![string is integer -strict $status]} {
    error "flow.status unreadable: $status"
  }
  return $status
}

# Router reports list each violation as a "violation type" line followed by
# its sources, layer and box. Any other line is taken as an unknown format.
proc drc_count {path} {
  if {![file exists $path]} {
    error "no [file tail $path]"
  }
  set count 0
  foreach line [split [read_text $path] "\n"] {
    set line [string trim $line]
    if {$line eq ""} continue
    if {[string match "violation type:*" $line]} {
      incr count
    } elseif {![regexp {^(srcs:|bbox|congestion information:|comment:)} $line]} {
      error "unread line in [file tail $path]: $line"
    }
  }
  return $count
}

proc wiring_faults {path} {
  if {![file exists $path]} {
    error "no wiring.txt"
  }
  set text [string trim [read_text $path]]
  if {![regexp {^wiring_faults (\d+)$} $text -> faults]} {
    error "unread wiring.txt: $text"
  }
  return $faults
}

# signoff_timing.txt: one line "CORNER setup|hold SLACK" per corner and check
proc timing {path} {
  if {![file exists $path]} {
    error "no signoff_timing.txt"
  }
  set slacks {}
  foreach line [split [string trim [read_text $path]] "\n"] {
    if {[llength $line] != 3} {
      error "unread timing line: $line"
    }
    lassign $line corner check slack
    if {$check ni {setup hold} || ![is_number $slack]} {
      error "unread timing line: $line"
    }
    dict set slacks ${corner}_${check}_slack $slack
  }
  return $slacks
}

# signoff_cells.txt: cells, macros and area of the finished layout
proc cells {path} {
  if {![file exists $path]} {
    error "no signoff_cells.txt"
  }
  set values {}
  foreach line [split [string trim [read_text $path]] "\n"] {
    if {[llength $line] != 2 || [lindex $line 0] ni {cells macros area}
        || ![is_number [lindex $line 1]]} {
      error "unread cell line: $line"
    }
    dict set values {*}$line
  }
  return $values
}

proc summarize {run design} {
  set reports $run/reports/asap7/$design/base
  set values {}
  set failures {}

  # every step of the flow ran
  if {[catch {flow_status $run} status]} {
    lappend failures $status
    dict set values routed unknown
  } elseif {$status != 0} {
    lappend failures "flow stopped with exit $status"
    dict set values routed no
  } elseif {![file exists $run/results/asap7/$design/base/6_final.v]} {
    lappend failures "no routed netlist"
    dict set values routed no
  } else {
    dict set values routed yes
  }

  # router and final design rules, opens and dead ends
  foreach {name path} [list route_drc $reports/5_route_drc.rpt \
      final_drc $reports/signoff_drc.rpt] {
    if {[catch {drc_count $path} count]} {
      lappend failures $count
      dict set values $name unread
    } else {
      dict set values $name $count
      if {$count > 0} {
        lappend failures "$name $count"
      }
    }
  }
  if {[catch {wiring_faults $reports/wiring.txt} faults]} {
    lappend failures $faults
    dict set values wiring_faults unread
  } else {
    dict set values wiring_faults $faults
    if {$faults > 0} {
      lappend failures "$faults wiring faults"
      dict set values routed no
    }
  }

  # setup and hold at both corners
  if {[catch {timing $reports/signoff_timing.txt} slacks]} {
    lappend failures $slacks
    set slacks {}
  }
  foreach corner {WC BC} {
    foreach check {setup hold} {
      set name ${corner}_${check}_slack
      if {![dict exists $slacks $name]} {
        lappend failures "no $corner $check slack"
        dict set values $name unread
        continue
      }
      set slack [dict get $slacks $name]
      dict set values $name $slack
      if {$slack < 0} {
        lappend failures "$corner $check slack $slack"
      }
    }
  }

  # size
  if {[catch {cells $reports/signoff_cells.txt} sizes]} {
    lappend failures $sizes
    set sizes {}
  }
  foreach name {cells macros area} {
    if {[dict exists $sizes $name]} {
      dict set values $name [dict get $sizes $name]
    } else {
      lappend failures "no $name"
      dict set values $name unread
    }
  }

  if {[file isdirectory $run]} {
    set summary [open $run/summary.txt w]
    puts $summary "design $design"
    foreach name $::columns {
      puts $summary "$name [dict get $values $name]"
    }
    puts $summary "result [expr {[llength $failures] == 0 ? "pass" : "fail"}]"
    close $summary
  }
  return [list $values $failures]
}

lassign $argv folder
set units [lrange $argv 1 end]
if {$folder eq "" || [llength $units] == 0} {
  puts stderr "usage: tclsh syn/pnr_summary.tcl PNR_FOLDER UNIT..."
  exit 1
}

set format "%-10s %-6s %9s %9s %13s %14s %13s %14s %13s %6s %6s %8s  %s"
puts [format $format unit {*}$columns result]
set missed {}
foreach unit $units {
  lassign [summarize $folder/$unit $unit] values failures
  set row [list [string map {btw_ {}} $unit]]
  foreach name $columns {
    lappend row [dict get $values $name]
  }
  lappend row [expr {[llength $failures] == 0 ? "pass" : "fail"}]
  puts [format $format {*}$row]
  if {[llength $failures] > 0} {
    lappend missed "$unit: [join $failures {, }]"
  }
}

if {[llength $missed] > 0} {
  foreach line $missed {
    puts stderr "layout misses, $line"
  }
  exit 1
}
