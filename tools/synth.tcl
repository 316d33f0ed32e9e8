# gatesyn tools/synth.tcl -top T [-parameter NAME=VALUE].. -sdc S.. -out DIR [-threads N]
#   [-lib L].. [-dont_use P].. [-stages DIR]
#   [-reset PORT].. [-tie_high CELL PIN] [-tie_low CELL PIN] [-unit NAME:PATH]..
#   [-F LIST].. [SOURCE]..

# helpers

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc figure {text name} {
  if {[regexp -line "^$name (\\S+)" $text -> value]} {
    return $value
  }
  return none
}

# paths in a file list count from its folder, and -F names a nested list
proc read_list {list_file} {
  set folder [file dirname $list_file]
  set files {}
  foreach line [split [read_text $list_file] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    set nested [regexp {^-F\s+(\S+)$} $line -> line]
    if {[file pathtype $line] ne "absolute"} {
      set line [file join $folder $line]
    }
    if {$nested} {
      lappend files {*}[read_list $line]
    } else {
      lappend files $line
    }
  }
  return $files
}

# arguments

set top ""
set sdcs {}
set stages ""
set out ""
set threads 1
set libs {}
set dont_use {}
set resets {}
set ties {}
set units {}
set sources {}
set parameters {}

for {set i 0} {$i < [llength $argv]} {incr i} {
  set word [lindex $argv $i]
  switch -- $word {
    -top { set top [lindex $argv [incr i]] }
    -parameter { lappend parameters -parameter [lindex $argv [incr i]] }
    -sdc { lappend sdcs [lindex $argv [incr i]] }
    -stages { set stages [lindex $argv [incr i]] }
    -out { set out [lindex $argv [incr i]] }
    -threads { set threads [lindex $argv [incr i]] }
    -lib { lappend libs [lindex $argv [incr i]] }
    -dont_use { lappend dont_use [lindex $argv [incr i]] }
    -reset { lappend resets [lindex $argv [incr i]] }
    -tie_high { lappend ties -high [lrange $argv [expr {$i + 1}] [incr i 2]] }
    -tie_low { lappend ties -low [lrange $argv [expr {$i + 1}] [incr i 2]] }
    -unit { lappend units [split [lindex $argv [incr i]] :] }
    -F { lappend sources {*}[read_list [lindex $argv [incr i]]] }
    default { lappend sources $word }
  }
}

foreach {name value} [list -top $top -sdc $sdcs -out $out -lib $libs] {
  if {$value eq ""} {
    error "synth.tcl: $name is missing"
  }
}
file mkdir $out

# libraries and settings

foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use]} {
  set_dont_use $dont_use
}
set_thread_count $threads
set_design_rules -same_polarity
if {[llength $resets]} {
  set_reset_inputs $resets
}
if {[llength $ties]} {
  set_tie_cells {*}$ties
}

# design

read_rtl -top $top {*}$parameters $sources
foreach sdc $sdcs {
  read_sdc $sdc
}
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# whole design

write_netlist $out/synth.v
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_cell_usage > $out/cells.txt
report_check_types -violators > $out/checks.txt
report_checks -path_count 20 > $out/paths.txt

set results [read_text $out/results.txt]
set cell_count [figure $results cells]
set register_count [figure $results registers]
set area [figure $results area]
set timed_slack [figure $results {worst slack}]

# the estimate adds wires, the clock tree and port buffers to the timing
set estimated_slack none
foreach {match value} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $out/estimate.txt]] {
  if {$estimated_slack eq "none" || $value < $estimated_slack} {
    set estimated_slack $value
  }
}

set macros [get_cells -filter is_macro *]
set macro_kinds {}
foreach macro $macros {
  dict incr macro_kinds [get_property $macro ref_name]
}

# units by endpoint

# every register and macro belongs to the unit with the longest matching path
set longest_first [lsort -decreasing -command {apply {{a b} {
  expr {[string length [lindex $a 1]] - [string length [lindex $b 1]]}
}}} $units]
set members [dict create]
foreach cell [concat [all_registers -cells] $macros] {
  set name [get_full_name $cell]
  set owner top
  foreach unit $longest_first {
    if {[string first "[lindex $unit 1]." $name] == 0} {
      set owner [lindex $unit 0]
      break
    }
  }
  dict lappend members $owner $cell
}

set unit_report [open $out/units.txt w]
set unit_rows {}
foreach unit [concat $units {{top {}}}] {
  set name [lindex $unit 0]
  if {![dict exists $members $name]} {
    lappend unit_rows [list $name none 0 - -]
    puts $unit_report "== $name: no endpoint cells\n"
    continue
  }
  set cells [dict get $members $name]
  report_checks -to $cells -path_count 1 > $out/unit.tmp
  set text [read_text $out/unit.tmp]
  set slack none
  set start -
  set end -
  regexp -line {^Endpoint ([^\s,]+), slack ([^\s,]+)} $text -> end slack
  regexp -line {^Startpoint ([^\s,]+)} $text -> start
  lappend unit_rows [list $name $slack [llength $cells] $start $end]
  puts $unit_report "== $name: [llength $cells] endpoint cells\n$text"
}
close $unit_report
file delete $out/unit.tmp

# summary

set failures {}
foreach {name slack} [list estimate $estimated_slack timing $timed_slack] {
  if {$slack eq "none"} {
    lappend failures "no timed path in the $name"
  } elseif {$slack < 0} {
    lappend failures "setup missed in the $name"
  }
}
foreach row $unit_rows {
  if {[lindex $row 0] ne "top" && [lindex $row 2] == 0} {
    lappend failures "[lindex $row 0] has no registers"
  }
}

set summary [open $out/summary.txt w]
puts $summary "top $top"
foreach clock [all_clocks] {
  puts $summary "clock [get_full_name $clock] [get_property $clock period]"
}
puts $summary "cells $cell_count"
puts $summary "registers $register_count"
puts $summary "area $area"
puts $summary "macros [llength $macros] $macro_kinds"
puts $summary "estimated_slack $estimated_slack"
puts $summary "timed_slack $timed_slack"
foreach row $unit_rows {
  lassign $row name slack count start end
  puts $summary [format "unit %-13s timed_slack %10s  endpoints %5s  from %s  to %s" \
    $name $slack $count $start $end]
}
foreach failure $failures {
  puts $summary "failure $failure"
}
close $summary

exit [expr {[llength $failures] > 0}]
