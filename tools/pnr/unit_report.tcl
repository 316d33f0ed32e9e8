# run by the flow as POST_FINAL_REPORT_TCL, after extraction

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set reports $::env(REPORTS_DIR)
if {![info exists unit_parasitics]} {
  set unit_parasitics extracted
}

# cells and area, without fill, tap and other physical-only cells

set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}
set cell_count 0
set macro_count 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_types [$master getType]] >= 0} {
    continue
  }
  if {[string match FILLER* [$master getName]] || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# signal nets with two or more pins and no wire

set net_count 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

# worst slack by corner

# report_worst_slack takes no corner here, so the slack comes from the paths
proc worst_slack {path_file} {
  set channel [open $path_file r]
  set text [read $channel]
  close $channel
  set worst none
  foreach {line slack} [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+slack} $text] {
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set slacks {}
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    set path_file $reports/unit_paths_${corner}_$kind.txt
    report_checks -path_delay $kind -corner $corner -group_path_count 3 \
      -fields {slew cap fanout} -digits 1 > $path_file
    lappend slacks $corner.$kind [worst_slack $path_file]
  }
}

set figures [open $reports/unit_figures.txt w]
puts $figures "parasitics $unit_parasitics"
puts $figures "cells $cell_count"
puts $figures "macros $macro_count"
puts $figures [format "area %.1f" $area]
puts $figures "nets $net_count"
puts $figures "unrouted [llength $unrouted]"
foreach {name slack} $slacks {
  puts $figures "slack $name $slack"
}
foreach net [lrange $unrouted 0 9] {
  puts $figures "unrouted_net $net"
}
close $figures
