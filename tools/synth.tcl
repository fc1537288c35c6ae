# ARGUMENTS
# mode: flat (netlist, timing, reference) or units (one module per unit, for area)
# top: kt_top, or one unit for a layout unit by unit
# design: the file list in rtl/ that holds top, kt_top, kt_pol_top or kt_acl_top
lassign $argv mode root out platform threads top design
if {$mode ni {flat units}} {
  error "mode must be flat or units, not '$mode'"
}
if {$top eq ""} {
  set top kt_top
}
if {$design eq ""} {
  set design kt_top
}
if {$design ni {kt_top kt_pol_top kt_acl_top}} {
  error "design must be kt_top, kt_pol_top or kt_acl_top, not '$design'"
}
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef
file mkdir $out

# LIBRARIES
# RVT at SS. The macro Liberty counts in ns, so it is read after a cell
# library, which sets the units to ps.
set_thread_count $threads
set libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$group
}
lappend libs $lib_dir/fakeram7_2048x39.lib
read_liberty {*}$libs

read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $lef_dir/fakeram7_2048x39.lef
flow_source $platform/setRC.tcl

# CELLS
# The cells that the platform keeps from synthesis stay barred here too
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R

# BUFFER TREES
# Wide nets get their buffers here, not only in layout, so the timing
# reports of this build do not blame paths on unbuffered fan-out.
set_layout_estimate -figures {pin_trees 4 hand_over 0}

# SOURCES
set sources {}
set includes {}
set list [open $root/rtl/$design.f]
foreach line [split [read $list] \n] {
  set line [string trim [string map [list {${KT_ROOT}} $root] $line]]
  if {$line eq "" || [string match //* $line] || [string match #* $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend includes -include [string trimright $dir +]
  } else {
    lappend sources $line
  }
}
close $list
read_rtl -top $top -define KT_MACROS -ignore_assertions {*}$includes {*}$sources

# DESIGN RULES
# Registers keep their polarity, so the equivalence check can pair them.
set_design_rules -same_polarity
set_reset_inputs rst_ni
set_memory_limit 4096
set_clock_gating -off

# The units build keeps every module, with logic still optimised across the
# borders, only to share out the area. The flat build is the netlist.
if {$mode eq "units"} {
  set_keep_hierarchy -all -across
}

# The engine and the ACL hang on kt_top's clock and their ports have the same
# budget, so all three designs read one SDC.
read_sdc $root/syn/kt_top.sdc

if {$mode eq "units"} {
  synthesize -effort medium
  report_results > $out/results.txt
  report_cell_usage > $out/cells.txt
  write_netlist $out/$top.v
  exit
}

synthesize -effort medium -stages $out/stages -removed $out/removed.txt

# REPORTS
report_results > $out/results.txt
report_worst_slack -max > $out/wns.txt
report_tns > $out/tns.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/drv.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/failing.txt

# WORST PATH OF EACH GROUP
# A group is one start and one end register or port, with bit and generate
# indexes left out.
proc group_of {name} {
  regsub {/(CLK|D)$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  regsub {\$_[A-Za-z0-9_]+} $name {} name
  return $name
}
set groups {}
set failing [open $out/failing.txt]
foreach line [split [read $failing] \n] {
  if {[regexp {^Endpoint (\S+), slack \S+, from (\S+)} $line -> end start]} {
    set key "[group_of $start] [group_of $end]"
    if {![dict exists $groups $key]} {
      dict set groups $key $end
    }
  }
}
close $failing
close [open $out/group_paths.txt w]
foreach end [lrange [dict values $groups] 0 99] {
  report_checks -to [list $end] >> $out/group_paths.txt
}

# WORST ENDPOINTS OF EACH UNIT
# Units are the instances under the top, found by their register names.
set ends {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {![regexp {^(u_[A-Za-z0-9_]+)\.} $name -> unit]} {
    set unit (top)
  }
  dict lappend ends $unit $pin
}
dict set ends (outputs) [all_outputs]
close [open $out/unit_slack.txt w]
foreach unit [lsort [dict keys $ends]] {
  set report [open $out/unit_slack.txt a]
  puts $report "Unit $unit"
  close $report
  report_checks -to [dict get $ends $unit] -format end -path_count 3 >> $out/unit_slack.txt
}

# NETLIST AND WORD-LEVEL REFERENCE
# The reference keeps each operator of the RTL as one cell, so products can
# be counted and placed by the names of their operands.
write_netlist $out/$top.v
write_reference -findings $out/reference.found -json $out/reference.json $out/reference.v
