# SLACK BY CORNER
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

# A failure here is written into the report rather than stopping the finished layout.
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
close $report

foreach corner $::env(CORNERS) {
  catch {report_checks -scenes $corner -path_delay max -group_path_count 5 -format end >> $report_file}
  catch {report_checks -scenes $corner -path_delay min -group_path_count 5 -format end >> $report_file}
}
catch {report_checks -path_delay max -fields {slew capacitance fanout} >> $report_file}
