# final figures on extracted parasitics, read by scripts/pnr_report.py
set out [open $::env(REPORTS_DIR)/6_layout.rpt w]
set block [ord::get_db_block]

# cells, macros and area
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# worst slack and the worst path per corner
proc path_depth {path_end} {
  set start [get_property $path_end startpoint]
  set depth 0
  foreach pin [[$path_end path] pins] {
    if {$pin eq $start} {
      break
    }
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
    if {$path_end eq ""} {
      puts $out "slack $corner $check none"
      continue
    }
    set slack [sta::format_time [$path_end slack] 1]
    set from [get_full_name [get_property $path_end startpoint]]
    set to [get_full_name [get_property $path_end endpoint]]
    puts $out "slack $corner $check $slack depth [path_depth $path_end] from $from to $to"
  }
}
close $out

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {fanout} \
    >> $::env(REPORTS_DIR)/6_layout_paths.rpt
}
