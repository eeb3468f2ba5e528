# gatesyn tools/synth.tcl OUT_DIR TOP FILE_LIST SDC THREADS PARAMETERS LIBERTY LEF DONT_USE
# PARAMETERS, LIBERTY, LEF and DONT_USE are lists; the standard cells come
# before the macros in LIBERTY, since the first file sets the time unit

if {[llength $argv] != 9} {
  puts stderr "synth.tcl: expected 9 words, got [llength $argv]"
  exit 1
}
lassign $argv out_dir top file_list sdc threads parameters liberty lef dont_use

proc fail {text} {
  puts stderr "synth: $text"
  exit 1
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# file list
set includes {}
set sources {}
foreach line [split [read_text $file_list] "\n"] {
  regsub {//.*$} $line {} line
  regsub {#.*$} $line {} line
  foreach word $line {
    if {[regexp {^\+incdir\+(.+)$} $word -> folder]} {
      foreach dir [split [string trimright $folder +] +] {
        lappend includes $dir
      }
    } elseif {[regexp {\.s?v$} $word]} {
      lappend sources $word
    } else {
      fail "unread word in $file_list: $word"
    }
  }
}
if {[llength $sources] == 0} {
  fail "no sources in $file_list"
}

# design
set_thread_count $threads
read_liberty -dont_use $dont_use {*}$liberty
read_lef {*}$lef

set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources

set_design_rules -same_polarity
read_sdc $sdc
synthesize

write_netlist $out_dir/$top.v

# totals
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

set results [read_text $out_dir/results.txt]
if {![regexp -line {^cells (\d+)$} $results -> cell_count]} {
  fail "no cell count in results.txt"
}
if {![regexp -line {^registers (\d+)$} $results -> register_count]} {
  fail "no register count in results.txt"
}
if {![regexp -line {^area ([0-9.eE+-]+)$} $results -> area]} {
  fail "no area in results.txt"
}
set worst [worst_slack -max]
if {$worst >= 1e29} {
  fail "no timed path"
}
set total [total_negative_slack -max]

# the estimate counts the buffers and wires that layout adds, where the
# reports above leave wide nets unbuffered
set estimated {}
foreach line [split [read_text $out_dir/estimate.txt] "\n"] {
  if {[regexp {^Path from .*, slack (-?[0-9.]+)$} $line -> value]} {
    if {$estimated eq {} || $value < $estimated} {
      set estimated $value
    }
  }
}
if {$estimated eq {}} {
  fail "no path in estimate.txt"
}

# worst paths of the design
report_checks -path_count 10 -format end > $out_dir/worst_end.txt
report_checks -path_count 10 > $out_dir/worst_paths.txt

# worst path groups: endpoints that differ only in bit or row indexes count once
report_checks -path_count 5000 -format end > $out_dir/endpoints.txt
set groups {}
foreach line [split [read_text $out_dir/endpoints.txt] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end value start]} {
    continue
  }
  regsub -all {\[[0-9]+\]} "$start $end" {[*]} key
  if {![dict exists $groups $key]} {
    dict set groups $key [list $value $start $end]
  }
}
if {[dict size $groups] == 0} {
  fail "no endpoint in endpoints.txt"
}
set channel [open $out_dir/worst_groups.txt w]
set count 0
foreach {key row} $groups {
  if {[incr count] > 20} {
    break
  }
  puts $channel [format "%10.1f  %s  ->  %s" {*}$row]
}
close $channel

# worst paths by unit: endpoints in each instance of the top, then at the
# output ports
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict set units [string range $name 0 [expr {$dot - 1}]] 1
  }
}
if {[dict size $units] == 0} {
  fail "no unit found in the netlist"
}

proc unit_slack {path} {
  set slack {}
  foreach line [split [read_text $path] "\n"] {
    if {[regexp {^Endpoint .*, slack (-?[0-9.]+)} $line -> value]} {
      if {$slack eq {} || $value < $slack} {
        set slack $value
      }
    }
  }
  return $slack
}

file mkdir $out_dir/units
set table {}
foreach unit [lsort [dict keys $units]] {
  set ends [get_cells $unit.*]
  report_checks -to $ends -path_count 5 -format end > $out_dir/units/$unit.end.txt
  report_checks -to $ends -path_count 3 > $out_dir/units/$unit.paths.txt
  set slack [unit_slack $out_dir/units/$unit.end.txt]
  if {$slack eq {}} {
    fail "no timed endpoint in $unit"
  }
  lappend table [list $unit $slack]
}
report_checks -to [all_outputs] -path_count 5 -format end > $out_dir/units/outputs.end.txt
report_checks -to [all_outputs] -path_count 3 > $out_dir/units/outputs.paths.txt
set slack [unit_slack $out_dir/units/outputs.end.txt]
if {$slack eq {}} {
  fail "no timed output port"
}
lappend table [list outputs $slack]

# summary
set channel [open $out_dir/summary.txt w]
puts $channel "top $top"
puts $channel "parameters [expr {[llength $parameters] ? $parameters : {defaults}}]"
puts $channel "cells $cell_count"
puts $channel "registers $register_count"
puts $channel "area_um2 $area"
puts $channel [format "worst_slack_ps %.1f" $worst]
puts $channel [format "estimated_worst_slack_ps %.1f" $estimated]
puts $channel [format "total_negative_slack_ps %.1f" $total]
puts $channel ""
puts $channel [format "%-16s %12s" unit worst_slack_ps]
foreach row [lsort -real -index 1 $table] {
  puts $channel [format "%-16s %12.1f" {*}$row]
}
puts $channel ""
puts $channel "worst path groups (slack, start, end)"
puts -nonewline $channel [read_text $out_dir/worst_groups.txt]
close $channel
