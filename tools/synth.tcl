proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# file lists as simulators take them: paths, -f, +incdir+, +define+, comments
proc read_file_list {list_file} {
  set files {}
  set include_dirs {}
  set defines {}
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set index 0} {$index < [llength $words]} {incr index} {
      set word [lindex $words $index]
      if {$word eq "-f" || $word eq "-F"} {
        incr index
        lassign [read_file_list [lindex $words $index]] more_files more_dirs more_defines
        lappend files {*}$more_files
        lappend include_dirs {*}$more_dirs
        lappend defines {*}$more_defines
      } elseif {[string match "+incdir+*" $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {lappend include_dirs $dir}
        }
      } elseif {[string match "+define+*" $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} {lappend defines $define}
        }
      } elseif {$word in {--timescale -y -v -I}} {
        # simulator options with a value carry no design text
        incr index
      } elseif {[string match "-*" $word] || [string match "+*" $word]} {
        continue
      } else {
        lappend files $word
      }
    }
  }
  return [list $files $include_dirs $defines]
}

set top [env_or SYNTH_TOP btw_top]
set out [env_or SYNTH_OUT .]
set stages [env_or SYNTH_STAGES ""]
file mkdir $out

# libraries: slow corner cells first for the time unit, macros last
foreach lib [env_or SYNTH_LIBS ""] {
  read_liberty $lib
}
foreach lef [env_or SYNTH_LEFS ""] {
  read_lef $lef
}
set_dont_use [env_or SYNTH_DONT_USE ""]
set_thread_count [env_or SYNTH_THREADS 1]

# Registers keep the polarity of the source so that the equivalence check can
# pair them. Reset gates let a four-state simulation of the netlist leave reset
# with known values.
set_design_rules -same_polarity
set_reset_inputs rst_n
set_reset_gates -where_needed

# design
lassign [read_file_list [env_or SYNTH_SOURCES ""]] files include_dirs defines
set rtl_options [list -top $top -ignore_assertions]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
foreach define $defines {
  lappend rtl_options -define $define
}
foreach param [env_or SYNTH_PARAMS ""] {
  lappend rtl_options -parameter $param
}
set library_dir [env_or SYNTH_LIBRARY_DIR ""]
if {$library_dir ne ""} {
  lappend rtl_options -library_dir $library_dir
}
read_rtl {*}$rtl_options $files

read_sdc [env_or SYNTH_SDC ""]

# build
set synth_options [list -effort [env_or SYNTH_EFFORT medium]]
if {$stages ne ""} {
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options

# reports
report_results > $out/results.txt
report_worst_slack -max > $out/worst_slack.txt
report_tns > $out/tns.txt
report_checks -path_count 10 -format end > $out/worst_endpoints.txt
report_checks -path_count 10 > $out/worst_paths.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/design_rules.txt

write_netlist $out/$top.v

# The estimate of the layout counts port buffers, wires and the repair of wide
# nets, so it is the slack to compare with the router. The unrepaired slack of
# report_checks is kept beside it.
set estimate_slack ""
set estimate_path ""
set channel [open $out/estimate.txt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.*slack (-?[0-9.]+)} $line -> from to slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_path "$from -> $to"
    }
  }
}
close $channel

set channel [open $out/summary.txt w]
puts $channel "top $top"
puts $channel "period [get_property [get_clocks clk] period]"
puts $channel "estimate_worst_slack $estimate_slack"
puts $channel "estimate_worst_path $estimate_path"
puts $channel "unrepaired_worst_slack [format %.1f [worst_slack -max]]"
puts $channel "unrepaired_tns [format %.1f [total_negative_slack -max]]"
set results [open $out/results.txt r]
foreach line [split [read $results] "\n"] {
  if {[regexp {^(cells|registers|area) (\S+)$} $line -> key value]} {
    puts $channel "$key $value"
  }
}
close $results
close $channel

# an unread or negative slack fails the run
if {$estimate_slack eq ""} {
  puts stderr "no slack read from $out/estimate.txt"
  exit 1
}
if {$estimate_slack < 0} {
  puts stderr "setup missed by the layout estimate: $estimate_slack ps ($estimate_path)"
  exit 1
}
