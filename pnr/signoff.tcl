# Layout sign-off figures

# Load the finished layout at both corners with its extracted wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source_step_tcl PRE SIGNOFF
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set figures [open $::env(PNR_SIGNOFF_FILE) w]
puts $figures "clock_period [get_property [get_clocks clk] period]"

# Size of the layout in square microns
set block [ord::get_db_block]
set micron [expr {double([$block getDbUnitsPerMicron])}]
set cell_area 0.0
set instances 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP_PRE ENDCAP_POST CORE_ANTENNACELL}} {
    continue
  }
  incr instances
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $micron / $micron}]
}
set core [$block getCoreArea]
set die [$block getDieArea]
puts $figures "instances $instances"
puts $figures "cell_area [format %.1f $cell_area]"
puts $figures "core_area [format %.1f [expr {[$core dx] * [$core dy] / $micron / $micron}]]"
puts $figures "die_size [format %.1f [expr {[$die dx] / $micron}]] [format %.1f [expr {[$die dy] / $micron}]]"

# Count signal nets with pins to join and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "routable_nets $nets"
puts $figures "unrouted_nets $unrouted"

# Count the violations in the router's own DRC report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file]
  set violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
  puts $figures "drc_violations $violations"
}

# Time setup and hold at each corner
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack $corner [worst_slack -max -corner $corner]"
  puts $figures "hold_slack $corner [worst_slack -min -corner $corner]"
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    > $::env(PNR_SIGNOFF_DIR)/setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    > $::env(PNR_SIGNOFF_DIR)/hold_$corner.rpt
}

close $figures
