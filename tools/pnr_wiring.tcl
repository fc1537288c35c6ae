# WIRING OF THE ROUTED UNIT (make pnr)
# The router's own connectivity check, by metal alone: opens, dead ends,
# rings and joints. It is a command of laypnr, so it runs apart from the
# layout checks in syn/, which keep to OpenROAD's commands.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set faults [check_wiring]
set report [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $report "wiring_faults $faults"
close $report
