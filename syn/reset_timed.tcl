# Restore the reset checks that reset_untimed.tcl cut for the floorplan repair
if {[info exists ::reset_pins] && [llength $::reset_pins] > 0} {
  unset_path_exceptions -to $::reset_pins
}
