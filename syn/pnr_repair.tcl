# Hold repair with a larger buffer allowance, sourced before clock tree synthesis and global route

# A unit's input ports arrive 50 ps after the ideal clock edge, while its
# registers sit up to 160 ps down the propagated clock tree at WC, so every path
# from an input port needs hold buffers. In vrx_sched these come to about a
# quarter of the instances, and the flow's repair stops at a fifth, so we let it
# go up to half. Only the number of buffers that the repair may insert changes.
if { [info commands ::vrx_flow_repair_timing_helper] eq "" } {
  rename ::repair_timing_helper ::vrx_flow_repair_timing_helper
  proc ::repair_timing_helper { args } {
    ::vrx_flow_repair_timing_helper {*}$args -max_buffer_percent 50
  }
}
