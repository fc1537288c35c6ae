source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ROUTING
# A signal net with two or more pins and no wire was left unrouted.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# SLACK PER CORNER
# Worst slack and total negative slack over every endpoint, one path each
proc endpoint_slacks {corner delay} {
  set file $::env(OBJECTS_DIR)/6_signoff_$corner\_$delay.txt
  report_checks -corner $corner -path_delay $delay -format end \
    -group_path_count 1000000 -endpoint_path_count 1 -digits 3 > $file
  set channel [open $file]
  set text [read $channel]
  close $channel
  set slacks {}
  foreach line [split $text \n] {
    if {[regexp {([-\d.]+)\s+\((VIOLATED|MET)\)\s*$} $line -> slack]} {
      lappend slacks $slack
    }
  }
  return $slacks
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slacks [endpoint_slacks $corner $delay]
    if {$slacks eq ""} {
      continue
    }
    set worst [tcl::mathfunc::min {*}$slacks]
    set total 0.0
    foreach slack $slacks {
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    puts $report [format "%s %s endpoints %d wns %.3f tns %.3f" \
                    $check $corner [llength $slacks] $worst $total]
  }
}
close $report

# NETLIST FOR THE EQUIVALENCE CHECK
# Tap, fill and decap cells carry no logic.
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(RESULTS_DIR)/6_final_logic.v
