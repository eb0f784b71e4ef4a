# openroad -exit syn/pnr_sta.tcl, with DSC_UNIT, DSC_RESULTS, DSC_WC_LIBS,
# DSC_BC_LIBS and DSC_REPORT in the environment
define_corners WC BC
foreach lib $::env(DSC_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(DSC_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db [file join $::env(DSC_RESULTS) 6_final.odb]
read_sdc [file join $::env(DSC_RESULTS) 6_final.sdc]
set_propagated_clock [all_clocks]

# one extraction serves both corners, as in the flow's own final report
read_spef [file join $::env(DSC_RESULTS) 6_final.spef]

# signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(DSC_REPORT) w]
puts $report "unit [[ord::get_db_block] getName]"
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set scene [sta::find_scene $corner]
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $report "${corner}_${check}_worst_slack_ps [sta::format_time $slack 1]"
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $report "${corner}_${check}_total_negative_slack_ps [sta::format_time $tns 1]"
  }
}
puts $report "unrouted_nets $unrouted"
close $report

foreach corner {WC BC} {
  report_checks -scenes $corner -path_delay max -group_path_count 5 -digits 1
  report_checks -scenes $corner -path_delay min -group_path_count 5 -digits 1
}
