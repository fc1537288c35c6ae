# ENDPOINT SLACKS
# Procedures that the layout checks (pnr_check.tcl) and the reset release
# check of synthesis (reset_check.tcl) share.

# Slack of every endpoint that report_checks finds for the given options,
# one path each, as a dict from pin to slack. The report goes to file. Where
# an endpoint is listed in more than one path group, its worst slack stands.
proc end_slacks {file args} {
  report_checks {*}$args -format end -group_path_count 1000000 -endpoint_path_count 1 \
    -digits 3 > $file
  set channel [open $file]
  set text [read $channel]
  close $channel
  set slacks {}
  foreach line [split $text \n] {
    if {![regexp {\((VIOLATED|MET)\)\s*$} $line]} {
      continue
    }
    if {![regexp {^(\S+) .*\s(-?\d+\.\d+)\s+\((VIOLATED|MET)\)\s*$} $line -> pin slack state]} {
      error "end_slacks: cannot read the line '$line' of $file"
    }
    # A violation smaller than the printed digits reads as 0.000
    if {$state eq "VIOLATED" && $slack >= 0} {
      error "end_slacks: $pin is violated by less than the printed digits in $file"
    }
    if {![dict exists $slacks $pin] || $slack < [dict get $slacks $pin]} {
      dict set slacks $pin $slack
    }
  }
  return $slacks
}

# Asynchronous clear and preset pins of registers that carry a reset. A pin
# held by a tie cell carries none and is not timed.
proc live_async_pins {} {
  set live {}
  foreach pin [all_registers -async_pins] {
    set tied 0
    foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
                      -filter "direction==output"] {
      if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
        set tied 1
      }
    }
    if {!$tied} {
      lappend live $pin
    }
  }
  return $live
}
