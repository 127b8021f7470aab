# Slow-corner timing of the synthesized netlist, driven by syn/synth.py
foreach lib $::env(VRX_LIBS) {
  read_liberty $lib
}
read_verilog $::env(VRX_NETLIST)
link_design vrx_top
read_sdc $::env(VRX_SDC)

set out $::env(VRX_OUT)

# Whole design
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format json > $out/setup_worst.json
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $out/setup_failing.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -slack_max 0 -format json > $out/setup_failing.json
report_wns -max > $out/setup_wns.txt
report_tns -max > $out/setup_tns.txt
report_wns -min > $out/hold_wns.txt

# Worst path ending in each unit and at the output ports
foreach unit $::env(VRX_UNITS) {
  set endpoints [get_cells -quiet "${unit}.*"]
  if { [llength $endpoints] == 0 } {
    puts "VRX_ERROR no cells found for unit $unit"
    continue
  }
  report_checks -path_delay max -to $endpoints -group_path_count 1 \
    -format json > $out/unit_$unit.json
}
report_checks -path_delay max -to [all_outputs] -group_path_count 1 \
  -format json > $out/unit_ports.json
puts "VRX_STA_DONE"
