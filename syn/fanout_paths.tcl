# Environment: DESIGN_NAME, TIME_NETLIST, TIME_LIBS, TIME_SDC, FANOUT_FROM, FANOUT_REPORT, and
# FANOUT_SPEF for a routed netlist.
foreach lib $::env(TIME_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIME_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(TIME_SDC)
if {[info exists ::env(FANOUT_SPEF)] && $::env(FANOUT_SPEF) ne ""} {
  read_spef $::env(FANOUT_SPEF)
  set_propagated_clock clk
}

# WORST PATH AND REACH OF EACH SOURCE
# A source is an input bus or a pattern of register names. The reach counts the register and
# port endpoints in its fan-out.
set report [open $::env(FANOUT_REPORT) w]
puts $report [format "%-28s %6s %9s %10s %9s  %s" source bits "slack ps" "arrival ps" endpoints "worst endpoint"]
foreach source [regexp -all -inline {\S+} $::env(FANOUT_FROM)] {
  set from [get_ports -quiet $source]
  if {[llength $from] == 0} {
    set from [get_ports -quiet [string cat $source {\[*\]}]]
  }
  set outputs $from
  if {[llength $from] == 0} {
    set from [get_cells -quiet $source]
    set outputs [get_pins -quiet -of_objects $from -filter "direction == output"]
  }
  if {[llength $from] == 0} {
    puts $report [format "%-28s %6d %9s %10s %9s  %s" $source 0 none none 0 -]
    continue
  }
  set reach [llength [get_fanout -from $outputs -flat -endpoints_only]]
  set path_end [lindex [find_timing_paths -from $from -path_delay max -group_path_count 1] 0]
  if {$path_end eq ""} {
    puts $report [format "%-28s %6d %9s %10s %9d  %s" $source [llength $from] none none $reach -]
    continue
  }
  puts $report [format "%-28s %6d %9.1f %10.1f %9d  %s" $source [llength $from] \
    [sta::time_sta_ui [$path_end slack]] [sta::time_sta_ui [$path_end data_arrival_time]] $reach \
    [get_full_name [$path_end pin]]]
}
close $report
