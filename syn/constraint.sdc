current_design $::env(DESIGN_NAME)

set clk_period 3125

create_clock -name clk -period $clk_period [get_ports i_clk]

# port budget between two units
# A path from a register in one unit to a register in its neighbor gets 40% of the period on
# the driving side, 20% for the repeated top-level wire and 40% on the receiving side. Each port
# delay is therefore the neighbor's 40% plus the wire, which leaves the unit its own 40%.
set unit_share [expr {0.4 * $clk_period}]
set wire_share [expr {0.2 * $clk_period}]
set io_max [expr {$unit_share + $wire_share}]

# neighbor clock
# On the chip a neighbor's registers sit behind a clock tree balanced to this unit's, so every
# port delay is taken from the clock pin of one of this unit's own registers. Before clock tree
# synthesis that pin has the ideal clock. After it, each corner's propagated arrival there stands
# for the neighbor's insertion delay at that corner, which one early and late pair of latencies
# on a virtual clock cannot do for the slow and the fast corner at once. The first register by
# name is taken so that every flow step reads the same pin.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set neighbor_clock [lindex [lsort $clock_pins] 0]

# A neighbor's register can drive an input over an abutting wire, so an input's minimum delay is
# the fastest clock-to-output of the platform's flops at the fast corner (32 ps, DFFHQNx1 at its
# smallest load and slew), rounded down. A crossbar's feed-through bits need it to meet the output
# minimum below without a hold buffer on every bit.
set in_min 30

# An output must stay stable past the receiving register's hold time plus the skew allowed
# between the clock trees of two units at the fast corner, about 50 ps in all.
set out_min -50

set data_inputs [all_inputs -no_clocks]

# top-level wire
# Every port sits on a repeated top-level wire. An input is driven by the wire's last repeater,
# taken as BUFx4, and an output drives about 50 um of M4 to the first repeater, 9 fF with that
# repeater's pin at the platform's 0.17 fF per um, rounded up to 10 fF.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 10 [all_outputs]
set reference [get_pins $neighbor_clock]
set_input_delay -max $io_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $in_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $reference [all_outputs]

# return path
# The return line leaves the memory port from registers and its read buffer, crosses the return
# crossbar's multiplexer and enters the host port's read path within one cycle. The crossbar's
# registered grant likewise crosses the return lists' head select and reaches the tracker's
# frees. The units at both ends keep their 40% and the top-level wires their 20%, and the steps
# between share the rest. The line gets 12.5% to leave the memory port, because the read buffer
# macro alone takes 218 ps from its clock, and the multiplexer 7.5%. The grant leaves the
# crossbar's registers within 10%, and the head select gets 20%, because the return lists and the
# tracker sit side by side in the memory port and their wire is given 10%.
set line_share [expr {0.125 * $clk_period}]
set grant_share [expr {0.1 * $clk_period}]
set inner_in {}
set inner_out {}
set inner_out_share 0
set inner_from {}
set inner_to {}
set inner_share 0
switch $::env(DESIGN_NAME) {
  clm_mem_port_ret {
    set inner_in {i_ret_gnt_valid i_ret_gnt_host i_ret_gnt_onehot}
    set inner_out {o_ret_valid o_ret_host o_ret}
    set inner_out_share $line_share
    set inner_from $inner_in
    set inner_to {o_free_valid o_free_idx o_free_host o_free_epoch}
    set inner_share [expr {0.2 * $clk_period}]
  }
  clm_ret_xbar {
    set inner_out {o_gnt_valid o_gnt_host o_gnt_onehot}
    set inner_out_share $grant_share
    set inner_from {i_ret_valid i_ret_host i_ret}
    set inner_to {o_host_valid o_host_ret}
    set inner_share [expr {0.075 * $clk_period}]
  }
}
if {[llength $inner_in] > 0} {
  set_input_delay -max [expr {$grant_share + $wire_share}] -clock clk -reference_pin $reference \
    [get_ports $inner_in]
}
if {[llength $inner_out] > 0} {
  set_output_delay -max [expr {$clk_period - $inner_out_share}] -clock clk \
    -reference_pin $reference [get_ports $inner_out]
}

# A path from an input straight to an output crosses the unit within the cycle (a crossbar or an
# arbiter grant). It is taken between registered ports of both neighbors, so it gets one unit
# share of its own, and the max delay counts the port delays as well.
set feedthrough_share $unit_share
set through_from {}
foreach port $data_inputs {
  if {[lsearch -exact $inner_from [regsub {\[.*} [get_name $port] {}]] < 0} {
    lappend through_from $port
  }
}
set_max_delay [expr {2 * $io_max + $feedthrough_share}] -from $through_from -to [all_outputs]
if {[llength $inner_from] > 0} {
  set_max_delay [expr {2 * $io_max + $inner_share}] -from [get_ports $inner_from] \
    -to [get_ports $inner_to]
}

# feedthrough clock
# On clk a feedthrough path would carry the reference pin's clock arrival in its input delay but
# not in its output delay, so once the clock is propagated it would lose the whole insertion
# delay at the slow corner and gain it at the fast one. It is timed on a virtual clock instead,
# on which the two neighbors' insertion delays cancel at every corner.
create_clock -name clk_feedthrough -period $clk_period
set_input_delay -max $io_max -clock clk_feedthrough -add_delay $data_inputs
set_input_delay -min $in_min -clock clk_feedthrough -add_delay $data_inputs
set_output_delay -max $io_max -clock clk_feedthrough -add_delay [all_outputs]
set_output_delay -min $out_min -clock clk_feedthrough -add_delay [all_outputs]
set_false_path -from [get_clocks clk] -to [get_clocks clk_feedthrough]
set_false_path -from [get_clocks clk_feedthrough] -to [get_clocks clk]
set_false_path -from [get_clocks clk] -through $data_inputs -to [all_outputs]
