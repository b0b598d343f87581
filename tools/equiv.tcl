# tclsh tools/equiv.tcl FOLDER TOP [RTL options..]
# FOLDER/in holds sources.f, the netlist TOP.v and its stages from tools/synth.tcl

lassign $argv folder top
set rtl_options [lrange $argv 2 end]
set folder [file normalize $folder]

set cell_libs {}
set all_libs $::env(WC_LIB_FILES)
foreach lib $all_libs {
  if {![string match fake* [file tail $lib]]} {
    lappend cell_libs $lib
  }
}

# reference: the RTL as word-level cells, with the macros as boxes compared at
# their pins
set box_options {}
foreach lib $all_libs {
  if {[string match fake* [file tail $lib]]} {
    lappend box_options --blackbox [file rootname [file tail $lib]]
  }
}
exec $::env(SYNTH) ref --top $top {*}$box_options --ignore-assertions \
  --findings $folder/in/ref.found -o $folder/in/ref.v \
  {*}$rtl_options -f $folder/in/sources.f >& $folder/ref.log

# Synthesis packs large stages with gzip under their .v name and keeps in the
# header's time field a length that the checker holds the unpacked text to. A
# stage that outgrows it, or loses the header, is refused, so the header is
# kept and that length raised by the bytes appended.
proc append_packed {data extra} {
  binary scan $data @3cu@4iu flags length
  set end 10
  if {$flags & 4} {
    binary scan $data @${end}su extra_length
    incr end [expr {2 + $extra_length}]
  }
  foreach flag {8 16} {
    if {$flags & $flag} {
      set end [expr {[string first "\0" $data $end] + 1}]
    }
  }
  set header [string replace [string range $data 0 [expr {$end - 1}]] 4 7 \
    [binary format i [expr {$length + [string length $extra]}]]]
  if {$flags & 2} {
    append header [binary format s [expr {[zlib crc32 $header] & 0xffff}]]
  }
  set text [zlib gunzip $data]
  append text $extra
  return [string cat $header [zlib deflate $text] \
    [binary format ii [zlib crc32 $text] [string length $text]]]
}

# The stages name the macros without declaring them, and the checker leaves out
# any stage it cannot read, so each gets the boxes of the reference appended.
set channel [open $folder/in/ref.v.boxes rb]
set boxes [read $channel]
close $channel
foreach stage [glob -nocomplain -directory $folder/in/stages *.v *.v.gz] {
  set channel [open $stage rb]
  set text [read $channel]
  close $channel
  # the name does not tell a packed stage, its first two bytes do
  if {[string range $text 0 1] eq "\x1f\x8b"} {
    set text [append_packed $text $boxes]
  } else {
    append text $boxes
  }
  set channel [open $stage wb]
  puts -nonewline $channel $text
  close $channel
}

# An x of the RTL may take any value in the netlist where the findings show
# values the text leaves open.
set golden_x free
set channel [open $folder/in/ref.found r]
foreach line [split [read $channel] "\n"] {
  if {[lindex $line 0] in {x undriven full_case parallel_case}} {
    set golden_x dont_care
  }
}
close $channel

proc quoted {paths} {
  set words {}
  foreach path $paths {
    lappend words "'$path'"
  }
  return "\[[join $words {, }]\]"
}

set job [open $folder/job.yaml w]
puts $job "input_paths:"
puts $job "  - [quoted {in/ref.v in/ref.v.boxes}]"
puts $job "  - [quoted [list in/$top.v in/ref.v.boxes]]"
puts $job "verilog_design1_top: '$top'"
puts $job "verilog_design2_top: '$top'"
puts $job "liberty_files: [quoted $cell_libs]"
if {[info exists ::env(EQUIV_RESET)] && $::env(EQUIV_RESET) ne ""} {
  lassign [split $::env(EQUIV_RESET) =] reset_name reset_value
  puts $job "mode: reset"
  puts $job "reset: {$reset_name: $reset_value}"
  puts $job "reset_cycles: $::env(EQUIV_RESET_CYCLES)"
} else {
  puts $job "mode: replace"
}
puts $job "golden_x: $golden_x"
puts $job "coarse_cells: true"
puts $job "clock: \['clk'\]"
puts $job "hints: \['in/stages'\]"
puts $job "report_json: 'report.json'"
puts $job "log_file: 'equiv.log'"
puts $job "budget_wall_s: $::env(EQUIV_BUDGET_S)"
foreach {name key} {EQUIV_THREADS threads EQUIV_RSS_GB budget_rss_gb} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    puts $job "$key: $::env($name)"
  }
}
close $job

# The checker refuses inputs in its working folder, so they lie in in/.
cd $folder
set status [catch {exec $::env(EQUIV) --config job.yaml >@ stdout 2>@ stderr} result options]
if {$status != 0} {
  set code [lindex [dict get $options -errorcode] 2]
  puts stderr "equivalence check of $top: exit $code (0 equal, 1 different, 2 no answer)"
  exit 1
}
puts "equivalence check of $top: equal"
