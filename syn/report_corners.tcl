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

# RESET CHECKS BY CORNER
# Recovery and removal fall in the asynchronous path group, apart from the data paths. A corner
# with no such path writes none, because a reset net left untimed must not pass as clean.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    if {[catch {
      set worst ""
      set total 0.0
      set endpoints 0
      foreach path_end [find_timing_paths -scenes $corner -path_delay $min_max -path_group asynchronous \
                          -group_path_count 10000000 -endpoint_path_count 1] {
        if {[$path_end check_role] ne $check} {
          continue
        }
        incr endpoints
        set slack [sta::time_sta_ui [$path_end slack]]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
        if {$slack < 0} {
          set total [expr {$total + $slack}]
        }
      }
      if {$worst eq ""} {
        puts $report "$corner $check worst_slack none endpoints 0"
      } else {
        puts $report [format "%-4s %-8s worst_slack %10.1f tns %12.1f endpoints %d" $corner $check \
          $worst $total $endpoints]
      }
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
  catch {report_checks -scenes $corner -path_group asynchronous -path_delay max >> $paths_file}
  catch {report_checks -scenes $corner -path_group asynchronous -path_delay min >> $paths_file}
}
