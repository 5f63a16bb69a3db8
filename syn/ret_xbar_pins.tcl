# Each bit of the return line runs from every port's input to every host's output through one
# multiplexer, so the pins of one bit are kept together on the edge.
proc pin_count {pattern} {
  set count 0
  foreach bterm [[ord::get_db_block] getBTerms] {
    if {[string match $pattern [$bterm getName]]} {
      incr count
    }
  }
  return $count
}

set ports [pin_count {i_ret_valid\[*}]
set hosts [pin_count {o_host_valid\[*}]
set line_bits [expr {[pin_count {i_ret\[*}] / $ports}]
for {set bit 0} {$bit < $line_bits} {incr bit} {
  set names {}
  for {set port 0} {$port < $ports} {incr port} {
    lappend names "i_ret\[[expr {$port * $line_bits + $bit}]\]"
  }
  for {set host 0} {$host < $hosts} {incr host} {
    lappend names "o_host_ret\[[expr {$host * $line_bits + $bit}]\]"
  }
  set_io_pin_constraint -group -order -pin_names $names
}
