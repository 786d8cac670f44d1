# Static timing of a synthesized netlist at one corner, ideal clocks and no wires.
# Environment: DESIGN_NAME, TIME_NETLIST, TIME_LIBS, TIME_SDC, TIME_REPORT.
foreach lib $::env(TIME_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIME_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(TIME_SDC)

# SLACK BY KIND
# Register and port data paths are the unit's figure. Recovery and removal are listed apart,
# because the reset net gets its buffer tree only in layout.
proc path_kind {path_end} {
  if {[string match "*recovery*" [$path_end check_role]] || [string match "*removal*" [$path_end check_role]]} {
    return reset
  }
  return data
}

# The first pin of a path after the clock port, which is the launching register's clock pin
# or a data input
proc path_start {path_end} {
  foreach pin [lreverse [[$path_end path] pins]] {
    set name [get_full_name $pin]
    if {$name ne "clk"} {
      return $name
    }
  }
  return clk
}

set report [open $::env(TIME_REPORT) w]
foreach {check min_max} {setup max hold min} {
  foreach kind {data reset} {
    set worst($kind) ""
    set total($kind) 0.0
    set failing($kind) 0
    set from($kind) ""
    set to($kind) ""
  }
  foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 1] {
    set kind [path_kind $path_end]
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst($kind) eq "" || $slack < $worst($kind)} {
      set worst($kind) $slack
      set from($kind) [path_start $path_end]
      set to($kind) [get_full_name [$path_end pin]]
    }
  }
  foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 10000000 -endpoint_path_count 1 \
                      -slack_max 0] {
    set kind [path_kind $path_end]
    incr failing($kind)
    set total($kind) [expr {$total($kind) + [sta::time_sta_ui [$path_end slack]]}]
  }
  foreach kind {data reset} {
    if {$worst($kind) eq ""} {
      puts $report "$check $kind worst_slack none"
    } else {
      puts $report [format "%s %s worst_slack %.1f tns %.1f failing %d from %s to %s" $check $kind \
        $worst($kind) $total($kind) $failing($kind) $from($kind) $to($kind)]
    }
  }
}
close $report

report_checks -path_delay max -group_path_count 10 -format end >> $::env(TIME_REPORT)
report_checks -path_delay max -fields {fanout capacitance slew} >> $::env(TIME_REPORT)
