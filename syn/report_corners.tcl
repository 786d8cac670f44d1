# SLACK BY CORNER
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

# A failure here is written into the report rather than stopping the finished layout, and the
# report script then refuses the unit.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    if {[catch {
      set scene [sta::find_scene $corner]
      set worst [sta::worst_slack_scene $scene $min_max]
      set total [sta::total_negative_slack_scene_cmd $scene $min_max]
      puts $report [format "%-4s %-5s worst_slack %10.1f tns %12.1f" $corner $check \
        [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
    } message]} {
      puts $report "$corner $check not reported: $message"
    }
  }
}

# ROUTING
# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"
puts $report "instances [llength [[ord::get_db_block] getInsts]]"
close $report

# WORST PATHS
set paths_file $::env(REPORTS_DIR)/6_corner_paths.rpt
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  catch {report_checks -scenes $corner -path_delay max -group_path_count 5 -format end >> $paths_file}
  catch {report_checks -scenes $corner -path_delay min -group_path_count 5 -format end >> $paths_file}
  catch {report_checks -scenes $corner -path_delay max -fields {slew capacitance fanout} >> $paths_file}
  catch {report_checks -scenes $corner -path_delay min -fields {slew capacitance fanout} >> $paths_file}
}
