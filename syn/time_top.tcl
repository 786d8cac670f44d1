# Environment: that of time_netlist.tcl, with TIME_PATHS and TIME_UNITS for the two reports below.
source [file join [file dirname [info script]] time_netlist.tcl]

# The first level of an instance path names the unit. Cells of the top's own glue have no such
# level, and ports belong to no unit.
proc unit_of {pin_name} {
  set slash [string last / $pin_name]
  if {$slash < 0} {
    return port
  }
  set dot [string first . $pin_name]
  if {$dot < 0 || $dot > $slash} {
    return top
  }
  return [string range $pin_name 0 [expr {$dot - 1}]]
}

# Units that a path passes through, in order. Cells that synthesis added at the top level, such
# as buffers, carry no unit and are skipped.
proc path_units {path_end} {
  set units {}
  foreach pin [lreverse [[$path_end path] pins]] {
    set unit [unit_of [get_full_name $pin]]
    if {$unit ni {port top} && $unit ni $units} {
      lappend units $unit
    }
  }
  return $units
}

proc path_text {path_end launch capture} {
  set text "[path_start $path_end] to [get_full_name [$path_end pin]]"
  set via [lmap unit [path_units $path_end] {
    if {$unit eq $launch || $unit eq $capture} continue
    set unit
  }]
  if {[llength $via] > 0} {
    append text " via [join $via {, }]"
  }
  return $text
}

# WORST PATHS
set path_count 50
set data_ends {}
foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
                    -sort_by_slack] {
  if {[path_kind $path_end] eq "data"} {
    lappend data_ends $path_end
  }
}
set report [open $::env(TIME_PATHS) w]
puts $report [format "%4s %9s  %-16s %-16s  %s" rank "slack ps" launch capture path]
set rank 0
foreach path_end [lrange $data_ends 0 [expr {$path_count - 1}]] {
  incr rank
  set start_pin [path_start $path_end]
  set end_pin [get_full_name [$path_end pin]]
  puts $report [format "%4d %9.1f  %-16s %-16s  %s to %s" $rank [sta::time_sta_ui [$path_end slack]] \
    [unit_of $start_pin] [unit_of $end_pin] $start_pin $end_pin]
}
close $report

# REGISTERS BY UNIT
set clock_pins [dict create]
foreach pin [all_registers -clock_pins] {
  dict lappend clock_pins [unit_of [get_full_name $pin]] $pin
}
set data_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend data_pins [unit_of [get_full_name $pin]] $pin
}

# UNIT PAIRS
# One search per launching unit, to the registers of every other unit. Each endpoint keeps its
# worst path, and a pair keeps the worst of its endpoints. A path end is freed by the next
# search, so the text of a pair's worst path is taken before it.
set pair_worst [dict create]
set pair_endpoints [dict create]
set pair_failing [dict create]
set pair_path [dict create]
foreach launch [lsort [dict keys $clock_pins]] {
  set start_time [clock seconds]
  set capture_pins {}
  dict for {unit pins} $data_pins {
    if {$unit ne $launch} {
      lappend capture_pins {*}$pins
    }
  }
  if {[llength $capture_pins] == 0} {
    continue
  }

  set launch_ends [dict create]
  foreach path_end [find_timing_paths -from [dict get $clock_pins $launch] -to $capture_pins -path_delay min_max \
                      -group_path_count [expr {[llength $capture_pins] + 1}] -endpoint_path_count 1] {
    set capture [unit_of [get_full_name [$path_end pin]]]
    set key [list $launch $capture [path_kind $path_end] [$path_end min_max]]
    set slack [sta::time_sta_ui [$path_end slack]]
    dict incr pair_endpoints $key
    if {$slack < 0} {
      dict incr pair_failing $key
    }
    if {![dict exists $pair_worst $key] || $slack < [dict get $pair_worst $key]} {
      dict set pair_worst $key $slack
      dict set launch_ends $key $path_end
    }
  }
  dict for {key path_end} $launch_ends {
    dict set pair_path $key [path_text $path_end $launch [lindex $key 1]]
  }
  puts [format "unit %s: %d capture units, %d s" $launch [llength [lsort -unique [lmap key [dict keys $launch_ends] \
    {lindex $key 1}]]] [expr {[clock seconds] - $start_time}]]
}

# PAIR TABLES
# Data paths are sorted by setup slack. Recovery and removal follow apart.
proc pair_value {table key {default ""}} {
  if {[dict exists $table $key]} {
    return [dict get $table $key]
  }
  return $default
}

set report [open $::env(TIME_UNITS) w]
foreach {kind title max_check min_check} {data "Data paths between units" setup hold
                                          reset "Recovery and removal between units" recovery removal} {
  set pairs {}
  foreach key [dict keys $pair_worst] {
    lassign $key launch capture key_kind
    if {$key_kind eq $kind && [list $launch $capture] ni $pairs} {
      lappend pairs [list $launch $capture]
    }
  }
  set rows {}
  foreach pair $pairs {
    lappend rows [list {*}$pair [pair_value $pair_worst [list {*}$pair $kind max] 1e9]]
  }
  puts $report $title
  puts $report [format "%-16s %-16s %11s %11s %9s %8s %8s  %s" launch capture "$max_check ps" "$min_check ps" \
    endpoints "$max_check" "$min_check" "worst $max_check path"]
  puts $report [format "%-16s %-16s %11s %11s %9s %8s %8s" "" "" "" "" "" failing failing]
  foreach row [lsort -real -index 2 $rows] {
    lassign $row launch capture
    set max_key [list $launch $capture $kind max]
    set min_key [list $launch $capture $kind min]
    set setup [pair_value $pair_worst $max_key]
    set hold [pair_value $pair_worst $min_key]
    puts $report [format "%-16s %-16s %11s %11s %9s %8d %8d  %s" $launch $capture \
      [expr {$setup eq "" ? "-" : [format %.1f $setup]}] [expr {$hold eq "" ? "-" : [format %.1f $hold]}] \
      [pair_value $pair_endpoints $max_key [pair_value $pair_endpoints $min_key 0]] \
      [pair_value $pair_failing $max_key 0] [pair_value $pair_failing $min_key 0] [pair_value $pair_path $max_key]]
  }
  puts $report ""
}
close $report
