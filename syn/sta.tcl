# sta syn/sta.tcl, with DSC_UNIT, DSC_NETLIST, DSC_LIBS and DSC_REPORT in the environment
foreach lib $::env(DSC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSC_NETLIST)
link_design $::env(DSC_UNIT)
read_sdc [file join [file dirname [info script]] constraint.sdc]

# Resets are unbuffered before placement, so paths from the reset ports are
# left out here and timed after layout instead.
set reset_ports [get_ports -quiet {rst srst}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

set report [open $::env(DSC_REPORT) w]
puts $report "unit $::env(DSC_UNIT)"
puts $report "worst_slack_ps [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "total_negative_slack_ps [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "failing_endpoints [sta::endpoint_violation_count max]"
close $report

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1
