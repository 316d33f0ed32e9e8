# run by the flow as POST_FINAL_REPORT_TCL, after extraction

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set reports $::env(REPORTS_DIR)
if {![info exists pnr_parasitics]} {
  set pnr_parasitics extracted
}

# cells, registers and area, without fill, tap and other physical-only cells

set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}
set cell_count 0
set register_count 0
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
  } elseif {[$master isSequential]} {
    incr register_count
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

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

# worst and total negative slack by corner

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc slacks {text} {
  set values {}
  foreach {line slack} [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+slack} $text] {
    lappend values $slack
  }
  return $values
}

proc worst {values} {
  if {![llength $values]} {
    return none
  }
  return [tcl::mathfunc::min {*}$values]
}

# the slack of one line of report_checks -format end
proc end_slack {line} {
  set number {(-?[0-9]+\.[0-9]+)}
  if {[regexp "^\\S.*\\s$number\\s+$number\\s+${number}(\\s+\\(\\w+\\))?\\s*\$" $line -> required actual slack]} {
    return $slack
  }
  return ""
}

# report_worst_slack takes no corner here, so the slack comes from the paths
set figures_by_corner {}
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    set path_file $reports/pnr_paths_${corner}_$kind.txt
    report_checks -path_delay $kind -corner $corner -group_path_count 3 \
      -fields {slew cap fanout} -digits 1 > $path_file
    lappend figures_by_corner slack $corner.$kind [worst [slacks [read_text $path_file]]]

    report_checks -path_delay $kind -corner $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 -format end -digits 1 > $reports/pnr_tns.tmp
    set tns 0.0
    foreach line [split [read_text $reports/pnr_tns.tmp] "\n"] {
      set slack [end_slack $line]
      if {$slack ne "" && $slack < 0} {
        set tns [expr {$tns + $slack}]
      }
    }
    lappend figures_by_corner tns $corner.$kind [format %.1f $tns]

    # recovery (max) and removal (min) of the asynchronous set and clear pins
    set reset_file $reports/pnr_resets_${corner}_$kind.txt
    report_checks -path_delay $kind -corner $corner -path_group {**async_default**} \
      -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 1 > $reset_file
    set reset_slacks {}
    foreach line [split [read_text $reset_file] "\n"] {
      set slack [end_slack $line]
      if {$slack ne ""} {
        lappend reset_slacks $slack
      }
    }
    lappend figures_by_corner reset $corner.$kind "[worst $reset_slacks] [llength $reset_slacks]"
  }
}
file delete $reports/pnr_tns.tmp

# the bounded clock crossings, both ways
foreach corner $::env(CORNERS) {
  set crossing_file $reports/pnr_crossings_$corner.txt
  report_checks -path_delay max -corner $corner -from [get_clocks pclk] -to [get_clocks clk_line] \
    -group_path_count 5 -digits 1 > $crossing_file
  report_checks -path_delay max -corner $corner -from [get_clocks clk_line] -to [get_clocks pclk] \
    -group_path_count 5 -digits 1 >> $crossing_file
  lappend figures_by_corner crossing $corner.max [worst [slacks [read_text $crossing_file]]]
}

# setup and hold from rx_sd, which is sampled with rx_data
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    set rx_sd_file $reports/pnr_rx_sd_${corner}_$kind.txt
    report_checks -path_delay $kind -corner $corner -from [get_ports rx_sd] -digits 1 > $rx_sd_file
    lappend figures_by_corner rx_sd $corner.$kind [worst [slacks [read_text $rx_sd_file]]]
  }
}

# registers with a set or clear pin, and the recovery and removal reports at
# every corner that time them; the tied pin of a cell with both has no check,
# so one timed pin is enough
set async_registers {}
foreach pin [all_registers -async_pins] {
  dict set async_registers [get_full_name [get_cells -of_objects $pin]] 1
}
set checks {}
set timed {}
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    lappend checks $corner.$kind
    foreach line [split [read_text $reports/pnr_resets_${corner}_$kind.txt] "\n"] {
      if {[end_slack $line] ne ""} {
        set pin [lindex $line 0]
        dict set timed $corner.$kind [string range $pin 0 [expr {[string last / $pin] - 1}]] 1
      }
    }
  }
}

# The stages of the reset synchronizers take the raw resets, or a reset of the
# other clock, and stay untimed. They are named by instance and bit, with the
# register type that synthesis appends to the name taken off.
set stage_names {}
set stages_expected 0
if {[info exists ::env(PNR_RESET_SYNCS)]} {
  foreach sync $::env(PNR_RESET_SYNCS) {
    for {set stage 0} {$stage < $::env(PNR_RESET_SYNC_STAGES)} {incr stage} {
      dict set stage_names "$sync.stage\[$stage\]" 1
      incr stages_expected
    }
  }
}

set untimed [open $reports/pnr_resets_untimed.txt w]
set exempt [open $reports/pnr_resets_synchronizers.txt w]
set untimed_count 0
set stage_count 0
foreach register [lsort [dict keys $async_registers]] {
  set missing {}
  foreach check $checks {
    if {![dict exists $timed $check $register]} {
      lappend missing $check
    }
  }
  regsub {\$_[0-9A-Z_]+$} $register {} name
  if {[dict exists $stage_names $name]} {
    puts $exempt "$register $missing"
    incr stage_count
  } elseif {[llength $missing]} {
    puts $untimed "$register $missing"
    incr untimed_count
  }
}
close $untimed
close $exempt

set figures [open $reports/pnr_figures.txt w]
puts $figures "parasitics $pnr_parasitics"
puts $figures "cells $cell_count"
puts $figures "registers $register_count"
puts $figures "macros $macro_count"
puts $figures [format "area %.1f" $area]
puts $figures [format "core_area %.1f" $core_area]
puts $figures [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
puts $figures "nets $net_count"
puts $figures "unrouted [llength $unrouted]"
puts $figures "reset_registers [dict size $async_registers] untimed $untimed_count synchronizer_stages $stage_count expected $stages_expected"
foreach {kind name value} $figures_by_corner {
  puts $figures "$kind $name $value"
}
foreach net [lrange $unrouted 0 9] {
  puts $figures "unrouted_net $net"
}
close $figures
