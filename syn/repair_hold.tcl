# The resizer stops hold repair once its buffers reach a share of the instances (20% by
# default). Every input has no minimum delay, so each input bit that reaches a register needs
# about the clock tree's insertion delay in buffers, and the crossbar units pass that share.
# The flow has no setting for it, so its repair call is wrapped here.
rename ::repair_timing_helper ::repair_timing_flow

proc ::repair_timing_helper { args } {
  # the platform keeps the ASAP7 delay cells out for pin access, a unit can take them back
  if { [env_var_exists_and_non_empty HOLD_DELAY_CELLS] } {
    unset_dont_use $::env(HOLD_DELAY_CELLS)
  }
  ::repair_timing_flow {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
