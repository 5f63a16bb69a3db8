# slow corner only
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}

# SYNTH_MODELS names units that take part as timing models of their own netlists
set models [expr {[info exists ::env(SYNTH_MODELS)] ? $::env(SYNTH_MODELS) : {}}]
proc unit_dir {unit kind} {
  return $::env(WORK_HOME)/units/$unit/$kind/asap7/$unit/base
}
foreach unit $models {
  read_liberty [unit_dir $unit results]/$unit.lib
}

# SYNTH_NETLISTS holds the whole netlist, or the top level and the units synthesized alone.
# yosys writes the parameters of black-box instances, which the OpenSTA reader refuses, so the
# netlist is read through a copy without them.
foreach netlist $::env(SYNTH_NETLISTS) {
  set in [open $netlist]
  set text [read $in]
  close $in
  if {[string first "#(\n" $text] >= 0} {
    regsub -all {#\(\n(?:\s+\.[A-Za-z0-9_]+\([^\n]*\n)+\s+\) } $text {} text
    set netlist $::env(RESULTS_DIR)/[file rootname [file tail $netlist]]_sta.v
    set out [open $netlist w]
    puts -nonewline $out $text
    close $out
  }
  read_verilog $netlist
}
set design $::env(DESIGN_NAME)
link_design $design
read_sdc $::env(SDC_FILE)

set build [file tail $::env(WORK_HOME)]
set report_dir $::env(REPORTS_DIR)
set status 0
file mkdir $report_dir

# the reset net has no buffer tree before placement, so only data paths are timed here
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_false_path -from [get_ports i_rst_n]
}

# clocks, port delays, loops and unconstrained endpoints are checked before any slack is trusted
check_setup -verbose > $report_dir/synth_setup.txt
if {[file size $report_dir/synth_setup.txt] > 0} {
  puts "synth $build: check_setup found problems, see synth_setup.txt"
  set status 1
}

# a unit that becomes a timing model keeps its inside paths here, its ports are timed with the
# top level
if {[info exists ::env(SYNTH_MODEL)] && $::env(SYNTH_MODEL)} {
  set start [clock seconds]
  write_timing_model -library_name $design -cell_name $design $::env(RESULTS_DIR)/$design.lib
  puts "synth $build: timing model written in [expr {[clock seconds] - $start}] s"
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
}

# cells per unit, a unit being an instance of the top module and the top module's own
# cells counting under its name
set registers [dict create]
foreach inst [all_registers -cells] {
  dict set registers [get_full_name $inst] 1
}

set lib_cells [dict create]
foreach unit $models {
  set in [open [unit_dir $unit reports]/synth_units.txt]
  dict set lib_cells $unit [list model [lrange [lsearch -inline [split [read $in] \n] {total *}] 1 4]]
  close $in
}

set cells [dict create]
set leaves [sta::leaf_instance_iterator]
while {[$leaves has_next]} {
  set inst [$leaves next]
  set name [get_full_name $inst]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? $design : [string range $name 0 [expr {$slash - 1}]]}]
  set lib_cell [$inst liberty_cell]
  set cell_name [$lib_cell name]
  if {![dict exists $lib_cells $cell_name]} {
    set kind [expr {[get_property $lib_cell is_memory] ? "macro" : "cell"}]
    dict set lib_cells $cell_name [list $kind [get_property $lib_cell area]]
  }
  lassign [dict get $lib_cells $cell_name] kind value
  switch $kind {
    model {
      set unit $name
      set counts $value
    }
    macro {
      set counts {0 0 1 0.0}
    }
    default {
      set counts [list 1 [dict exists $registers $name] 0 $value]
    }
  }
  if {![dict exists $cells $unit]} {
    dict set cells $unit {0 0 0 0.0}
  }
  dict set cells $unit [lmap total [dict get $cells $unit] count $counts {expr {$total + $count}}]
}
$leaves finish

set kinds [dict create]
dict for {unit counts} $cells {
  dict lappend kinds [regsub -all {\[[0-9]+\]} $unit {[*]}] $unit
}

set out [open $report_dir/synth_units.txt w]
puts $out [format "%-32s %6s %10s %10s %7s %12s" unit copies cells flops macros area_um2]
set totals {0 0 0 0.0}
foreach kind [lsort -dictionary [dict keys $kinds]] {
  set copies [dict get $kinds $kind]
  set sums {0 0 0 0.0}
  foreach unit $copies {
    set sums [lmap total $sums count [dict get $cells $unit] {expr {$total + $count}}]
  }
  lassign $sums count flops macros area
  puts $out [format "%-32s %6d %10d %10d %7d %12.1f" $kind [llength $copies] $count $flops \
    $macros $area]
  set totals [lmap total $totals count $sums {expr {$total + $count}}]
}
lassign $totals count flops macros area
puts $out [format "%-32s %6s %10d %10d %7d %12.1f" total {} $count $flops $macros $area]
close $out
puts "synth $build: $count cells, $flops flops, $macros macros, [format %.0f $area] um2 of cells"

# worst paths, one per endpoint
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/synth_paths.txt

# endpoints within a nanosecond of failing, ranked by register pair with bit and instance
# indices folded together. Only the worst path of an endpoint is seen, so two more rounds
# hide the startpoints already listed to show the next ones. Those false paths come after
# every figure above and are for this list alone.
proc register_name {pin_name} {
  regsub -all {\\?\[[0-9]+\\?\]} $pin_name {[*]} name
  regsub {/(CLK|D|Q|QN)$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  return $name
}

set worst [sta::worst_slack_cmd max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max -0.001]]

report_tns -max -digits 1
report_wns -max -digits 1

set groups [dict create]
set reports [list]
set out [open $report_dir/synth_group_paths.txt w]
close $out
for {set round 0} {$round < 3} {incr round} {
  set starts [dict create]
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 1000 -sort_by_slack] {
    set start_pin [get_property $path_end startpoint]
    set end_pin [get_property $path_end endpoint]
    # a register is named by its cell, a port by itself (its net can reach several cells)
    if {![$start_pin is_top_level_port]} {
      set start_pin [get_cells -of_objects $start_pin]
    }
    set from [register_name [get_full_name $start_pin]]
    set key [list $from [register_name [get_full_name $end_pin]]]
    dict lappend starts $from $start_pin
    if {[dict exists $groups $key]} {
      dict with groups $key {
        incr count
      }
    } else {
      dict set groups $key [dict create slack [get_property $path_end slack] count 1]
      if {[dict size $groups] <= 30} {
        lappend reports $start_pin $end_pin
      }
    }
  }

  # a new search frees the path ends of the last one, so the reports wait for the loop's end
  foreach {start_pin end_pin} $reports {
    report_checks -path_delay max -from $start_pin -to $end_pin -fields {fanout cap slew} \
      -digits 1 >> $report_dir/synth_group_paths.txt
  }
  set reports [list]
  dict for {from pins} $starts {
    set_false_path -from $pins
  }
}

set order [lsort -real -index 1 [lmap key [dict keys $groups] {
  list $key [dict get $groups $key slack]
}]]
set out [open $report_dir/synth_groups.txt w]
puts $out [format "%9s %9s  %s" slack_ps endpoints "startpoint -> endpoint"]
foreach item $order {
  lassign [lindex $item 0] from to
  set count [dict get $groups [lindex $item 0] count]
  puts $out [format "%9.1f %9d  %s -> %s" [lindex $item 1] $count $from $to]
}
close $out

if {abs($worst) > 1e6} {
  puts "synth $build: no constrained path"
  exit 1
}
set slack [sta::format_time $worst 1]
puts "synth $build: worst setup slack $slack ps at the slow corner, $failing failing endpoints"
puts "synth $build: [dict size $groups] register groups within 1000 ps, reports in $report_dir"
if {$slack < 0} {
  puts "synth $build: negative slack"
  set status 1
}

# paths inside a modelled unit were timed in the unit's own run
foreach unit $models {
  if {![file exists [unit_dir $unit reports]/synth_slack.txt]} {
    puts "synth $build: $unit has no timing result"
    set status 1
    continue
  }
  set in [open [unit_dir $unit reports]/synth_slack.txt]
  lassign [read $in] unit_slack unit_failing unit_status
  close $in
  puts "synth $build: inside $unit, worst setup slack $unit_slack ps, $unit_failing failing endpoints"
  if {$unit_status != 0} {
    set status 1
  }
}

set out [open $report_dir/synth_slack.txt w]
puts $out "$slack $failing $status"
close $out
exit $status
