# Setup and hold of the routed block at each corner, read by syn/pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set report $::env(REPORTS_DIR)/vrx_${corner}_${check}.rpt
    set out [open $report w]
    puts $out "VRX worst path"
    close $out
    report_checks -path_delay $check -scenes $corner -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} >> $report

    # One line per failing endpoint, summed into TNS by the script
    set out [open $report a]
    puts $out "VRX failing endpoints"
    close $out
    report_checks -path_delay $check -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max -0.001 -format end >> $report
    set out [open $report a]
    puts $out "VRX end"
    close $out
  }
}

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set out [open $::env(REPORTS_DIR)/vrx_routing.rpt w]
puts $out "VRX routing"
puts $out "nets $nets"
puts $out "unrouted $unrouted"
puts $out "routed [expr {[design_is_routed] ? 1 : 0}]"
puts $out "VRX end"
close $out
