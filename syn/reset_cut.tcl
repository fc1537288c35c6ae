# RESET BEFORE PLACEMENT
# Until placement buffers it, the reset net is one net to every reset flop,
# and its delay means nothing. Recovery and removal are cut for the stages up
# to the clock tree, where reset_timing.tcl drops the cut again. A unit
# without reset flops (the flow table) has nothing to cut.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
