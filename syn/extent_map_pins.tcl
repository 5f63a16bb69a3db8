source [file join [file dirname [info script]] extent_map_rows.tcl]

# lookup entries on the edge beside the read-data end of their forward map
set entry_pins 0
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[string match {o_lk_entry\[*} [$bterm getName]]} {
    incr entry_pins
  }
}
set forward_maps [llength [lsearch -all [concat $bottom_row $top_row] fmap]]
set entry_bits [expr {$entry_pins / $forward_maps}]
foreach {row edge} [list $bottom_row bottom $top_row top] {
  set x $first_x
  foreach {ram index orientation} $row {
    if {$ram == "fmap"} {
      set names {}
      for {set bit 0} {$bit < $entry_bits} {incr bit} {
        lappend names "o_lk_entry\[[expr {$index * $entry_bits + $bit}]\]"
      }
      set_io_pin_constraint -pin_names $names \
        -region $edge:[expr {$x - $halo}]-[expr {$x + $width + $halo}]
    }
    set x [expr {$x + $pitch}]
  }
}
