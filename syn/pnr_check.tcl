source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] end_slacks.tcl]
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

# CONSTRAINTS
# Every port but the clock has a minimum and a maximum delay, every register
# is clocked, no loop is cut and every endpoint is timed. The report lists
# each gap and stays empty when there is none. Timing is brought up to date
# first, so the notes of linking each corner's cells go to the log instead.
report_worst_slack -max
report_worst_slack -min
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops \
  > $::env(REPORTS_DIR)/6_check_setup.rpt

# CLOCKS
foreach clock [all_clocks] {
  puts $report [format "clock %s period %.3f propagated %d" [get_full_name $clock] \
                  [get_property $clock period] [get_property $clock is_propagated]]
}

# SLACK PER CORNER
# Worst slack and total negative slack over every endpoint, one path each.
# Setup and hold include recovery and removal at the reset pins.
set endpoints {}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set by_pin [end_slacks $::env(OBJECTS_DIR)/6_signoff_$corner\_$delay.txt \
                  -corner $corner -path_delay $delay]
    dict set endpoints $corner $delay $by_pin
    set slacks [dict values $by_pin]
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

# RESET PINS
# The constraint check above passes over pins with only recovery and
# removal checks, so each live reset pin must be among the endpoints timed
# above, for recovery with the late paths and removal with the early ones.
# The flop count (macros left out) goes with it, so that a library whose
# flops show no reset pins cannot pass as a unit without resets.
set live [live_async_pins]
set db [ord::get_db]
set flops 0
foreach cell [all_registers -cells -edge_triggered] {
  if {![[$db findMaster [get_property $cell ref_name]] isBlock]} {
    incr flops
  }
}
puts $report "flops $flops"
puts $report "reset_pins [llength $live]"
if {[llength $live] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set by_pin [dict get $endpoints $corner $delay]
      set slacks {}
      foreach pin $live {
        set name [get_full_name $pin]
        if {[dict exists $by_pin $name]} {
          lappend slacks [dict get $by_pin $name]
        }
      }
      set worst [expr {[llength $slacks] ? [tcl::mathfunc::min {*}$slacks] : "none"}]
      puts $report [format "%s %s timed %d wns %s" $check $corner [llength $slacks] $worst]
    }
  }
}
close $report

# NETLIST FOR THE EQUIVALENCE CHECK
# Tap, fill and decap cells carry no logic.
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(RESULTS_DIR)/6_final_logic.v
