# RESET TIMING
# Placement has buffered the reset net by now, so recovery and removal at
# the asynchronous reset pins are timed and repaired from here on. A unit
# without reset flops (the flow table) has no cut to drop, and the router
# refuses an empty list.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
