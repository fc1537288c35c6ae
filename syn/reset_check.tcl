source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement

# RESET RELEASE
# Recovery and removal of every asynchronous reset pin, with the reset net
# buffered by placement and the clock tree built, at each corner. A block
# reports the worst endpoint of each check and the number of pins timed.
set pins [all_registers -async_pins]
set report [open $::env(REPORTS_DIR)/4_reset_release.rpt w]

# Pins held by a tie cell carry no reset and are not timed
set live {}
foreach pin $pins {
  set tied 0
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction==output"] {
    if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      set tied 1
    }
  }
  if {!$tied} {
    lappend live [get_full_name $pin]
  }
}
puts $report "reset_pins [llength $live]"

proc async_slacks {pins corner delay} {
  set file $::env(OBJECTS_DIR)/4_reset_release_$corner\_$delay.txt
  report_checks -to $pins -corner $corner -path_delay $delay -format end \
    -group_path_count 1000000 -endpoint_path_count 1 -digits 3 > $file
  set channel [open $file]
  set text [read $channel]
  close $channel
  set slacks {}
  foreach line [split $text \n] {
    if {[regexp {^(\S+) .*\s([-\d.]+)\s+\((VIOLATED|MET)\)\s*$} $line -> pin slack]} {
      dict set slacks $pin $slack
    }
  }
  return $slacks
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set slacks [async_slacks $pins $corner $delay]
    if {$slacks eq ""} {
      continue
    }
    puts $report [format "%s %s endpoints %d wns %.3f" $check $corner [dict size $slacks] \
                    [tcl::mathfunc::min {*}[dict values $slacks]]]
    foreach pin $live {
      if {![dict exists $slacks $pin]} {
        puts $report "untimed $check $corner $pin"
      }
    }
    report_checks -to $pins -corner $corner -path_delay $delay -digits 1 \
      > $::env(REPORTS_DIR)/4_reset_release_$corner\_$check.rpt
  }
}
close $report
