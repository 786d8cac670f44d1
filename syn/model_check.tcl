# Check of a unit's timing model against its netlist. The wrapper that assemble.tcl wrote holds
# only the model and is timed from the same constraints. Through every port the model's setup
# slack must not exceed the netlist's by more than TIME_MODEL_TOL ps, and a port must be timed
# in both or in neither. Hold is compared and not judged, because the model keeps one
# clock-to-output delay per output, the longest.
#
# Environment: TIME_LIBS, TIME_SDC, TIME_WORK (with ports.txt and model_wrapper.v from
# assemble.tcl), DESIGN_NAME, TIME_MODEL (the model), TIME_MODEL_TOL, TIME_MODEL_CHECK (the
# table of ports, with a summary line last).
foreach lib $::env(TIME_LIBS) {
  read_liberty $lib
}
read_liberty $::env(TIME_MODEL)
read_verilog [file join $::env(TIME_WORK) model_wrapper.v]
if {![link_design -no_black_boxes $::env(DESIGN_NAME)_wrapper]} {
  error "the model has no cell $::env(DESIGN_NAME)"
}
read_sdc $::env(TIME_SDC)

# A port with no timed path reads as a slack beyond 1e20, or as no number.
proc untimed {value} {
  return [expr {![string is double -strict $value] || abs($value) > 1e20}]
}

set tolerance [expr {double($::env(TIME_MODEL_TOL))}]
set checked 0
set mismatches 0
set setup_optimism 0.0
set setup_pessimism 0.0
set hold_optimism 0.0
set setup_optimism_port -
set hold_optimism_port -
set report [open $::env(TIME_MODEL_CHECK) w]
puts $report [format "%-48s %12s %12s %12s %12s" port "setup net" "setup model" "hold net" "hold model"]
set port_file [open [file join $::env(TIME_WORK) ports.txt]]
while {[gets $port_file row] >= 0} {
  lassign $row name net_max net_min
  set port [get_ports $name]
  set model_max [get_property $port slack_max]
  set model_min [get_property $port slack_min]
  set line [format "%-48s %12s %12s %12s %12s" $name $net_max $model_max $net_min $model_min]

  if {[untimed $net_max] != [untimed $model_max]} {
    incr checked
    incr mismatches
    append line "  MISMATCH"
  } elseif {![untimed $net_max]} {
    incr checked
    set difference [expr {$model_max - $net_max}]
    if {$difference > $tolerance} {
      incr mismatches
      append line "  MISMATCH"
    }
    if {$difference > $setup_optimism} {
      set setup_optimism $difference
      set setup_optimism_port $name
    }
    if {-$difference > $setup_pessimism} {
      set setup_pessimism [expr {-$difference}]
    }
  }

  if {![untimed $net_min] && ![untimed $model_min]} {
    set difference [expr {$model_min - $net_min}]
    if {$difference > $hold_optimism} {
      set hold_optimism $difference
      set hold_optimism_port $name
    }
  }
  puts $report $line
}
close $port_file
puts $report [format "model_check setup_checked %d mismatches %d setup_optimism %.1f at %s setup_pessimism %.1f\
  hold_optimism %.1f at %s tolerance %.1f" $checked $mismatches $setup_optimism $setup_optimism_port \
  $setup_pessimism $hold_optimism $hold_optimism_port $tolerance]
close $report
