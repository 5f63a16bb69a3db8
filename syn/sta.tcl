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

# yosys writes the parameters of black-box instances, which the OpenSTA reader refuses, so such a
# netlist is read through a copy without them
foreach netlist $::env(SYNTH_NETLISTS) {
  set in [open $netlist]
  set text [read $in]
  close $in
  if {[regsub -all {#\(\n(?:\s+\.[A-Za-z0-9_]+\([^\n]*\n)+\s+\) } $text {} text]} {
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
file mkdir $report_dir
set status 0

# before the reset is set false below, so that a flop loaded from the reset alone (the APB
# ready) still counts as constrained
check_setup -verbose > $report_dir/synth_setup.txt
if {[file size $report_dir/synth_setup.txt] > 0} {
  puts "synth $build: check_setup found problems, see synth_setup.txt"
  set status 1
}

# the reset net has no buffer tree before placement, so only data paths are timed here
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_false_path -from [get_ports i_rst_n]
}

# a unit that becomes a timing model keeps its inside paths here, its ports are timed with the
# top level
if {[info exists ::env(SYNTH_MODEL)] && $::env(SYNTH_MODEL)} {
  write_timing_model -library_name $design -cell_name $design $::env(RESULTS_DIR)/$design.lib
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
}

# cells, flops, macros and area per unit, the top module's own cells under its name and a timing
# model as the totals of its own run
set flops [dict create]
foreach inst [all_registers -cells] {
  dict set flops [get_full_name $inst] 1
}
set cell_kinds [dict create]
foreach unit $models {
  set in [open [unit_dir $unit reports]/synth_units.txt]
  set total [lsearch -inline [split [read $in] \n] {total *}]
  dict set cell_kinds $unit [list model [lrange $total 1 4]]
  close $in
}
set units [dict create]
set leaves [sta::leaf_instance_iterator]
while {[$leaves has_next]} {
  set inst [$leaves next]
  set name [get_full_name $inst]
  set unit [expr {[string first / $name] < 0 ? $design : [lindex [split $name /] 0]}]
  set cell [$inst liberty_cell]
  if {![dict exists $cell_kinds [$cell name]]} {
    dict set cell_kinds [$cell name] \
      [list [expr {[get_property $cell is_memory] ? "macro" : "cell"}] [get_property $cell area]]
  }
  lassign [dict get $cell_kinds [$cell name]] kind value
  switch $kind {
    model { set unit $name; set counts $value }
    macro { set counts {0 0 1 0.0} }
    default { set counts [list 1 [dict exists $flops $name] 0 $value] }
  }
  if {![dict exists $units $unit]} {
    dict set units $unit {0 0 0 0.0}
  }
  dict set units $unit [lmap total [dict get $units $unit] count $counts {expr {$total + $count}}]
}
$leaves finish

# copies of one unit fold together by their instance indices
set kinds [dict create]
dict for {unit sums} $units {
  dict lappend kinds [regsub -all {\[[0-9]+\]} $unit {[*]}] $unit
}

set out [open $report_dir/synth_units.txt w]
puts $out [format "%-32s %6s %10s %10s %7s %12s" unit copies cells flops macros area_um2]
set totals {0 0 0 0.0}
foreach kind [lsort -dictionary [dict keys $kinds]] {
  set sums {0 0 0 0.0}
  foreach unit [dict get $kinds $kind] {
    set sums [lmap total $sums count [dict get $units $unit] {expr {$total + $count}}]
  }
  set copies [llength [dict get $kinds $kind]]
  puts $out [format "%-32s %6d %10d %10d %7d %12.1f" $kind $copies {*}$sums]
  set totals [lmap total $totals count $sums {expr {$total + $count}}]
}
puts $out [format "%-32s %6s %10d %10d %7d %12.1f" total {} {*}$totals]
close $out
lassign $totals count flop_count macros area
puts "synth $build: $count cells, $flop_count flops, $macros macros, [format %.0f $area] um2 of cells"

# worst paths, one per endpoint, over all paths and between registers
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/synth_paths.txt
set from_registers [all_registers -clock_pins]
set to_registers [all_registers -data_pins]
report_checks -path_delay max -from $from_registers -to $to_registers -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $report_dir/synth_reg_paths.txt
report_tns -max -digits 1
report_wns -max -digits 1

set worst [sta::worst_slack_cmd max]
if {abs($worst) > 1e6} {
  puts "synth $build: no constrained path"
  exit 1
}
set slack [sta::format_time $worst 1]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max -0.001]]
puts "synth $build: worst setup slack $slack ps at the slow corner, $failing failing endpoints"
set register_path [find_timing_paths -path_delay max -from $from_registers -to $to_registers]
if {[llength $register_path] > 0} {
  set register_slack [format %.1f [get_property [lindex $register_path 0] slack]]
  puts "synth $build: worst setup slack between registers $register_slack ps"
}
if {$slack < 0} {
  puts "synth $build: negative slack"
  set status 1
}

# paths inside a modelled unit were timed in the unit's own run
foreach unit $models {
  set result [unit_dir $unit reports]/synth_slack.txt
  if {![file exists $result]} {
    puts "synth $build: $unit has no timing result"
    set status 1
    continue
  }
  set in [open $result]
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
