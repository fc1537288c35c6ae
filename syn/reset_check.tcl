source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] end_slacks.tcl]
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement

# RESET RELEASE
# Recovery and removal of every asynchronous reset pin, with the reset net
# buffered by placement and the clock tree built, at each corner. A block
# reports the worst endpoint of each check and the number of pins timed.
set pins [all_registers -async_pins]
set report [open $::env(REPORTS_DIR)/4_reset_release.rpt w]

set live [live_async_pins]
puts $report "reset_pins [llength $live]"

# The synchronizer's own pins are reached from rst_ni under the input budget,
# every other pin from the synchronizer's output over the distribution net.
# The two are reported apart so that the net's figures stand on their own.
set sources [dict create net [all_registers -clock_pins] input [all_inputs -no_clocks]]

foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set timed {}
    dict for {name from} $sources {
      set slacks [end_slacks $::env(OBJECTS_DIR)/4_reset_release_$corner\_$delay\_$name.txt \
        -from $from -to $pins -corner $corner -path_delay $delay]
      if {$slacks eq ""} {
        continue
      }
      puts $report [format "%s %s %s endpoints %d wns %.3f" $check $corner $name \
                      [dict size $slacks] [tcl::mathfunc::min {*}[dict values $slacks]]]
      set timed [dict merge $timed $slacks]
      report_checks -from $from -to $pins -corner $corner -path_delay $delay -digits 1 \
        > $::env(REPORTS_DIR)/4_reset_release_$corner\_$check\_$name.rpt
    }
    foreach pin $live {
      if {![dict exists $timed [get_full_name $pin]]} {
        puts $report "untimed $check $corner [get_full_name $pin]"
      }
    }
  }
}
close $report
