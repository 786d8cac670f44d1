# The reset net has no buffer tree until placement, so its recovery and removal
# checks would steer the floorplan repair. They are cut here and restored by
# reset_timed.tcl before the floorplan is written.
set ::reset_pins [get_pins -quiet {*/RESETN */SETN}]
if {[llength $::reset_pins] > 0} {
  set_false_path -to $::reset_pins
}
