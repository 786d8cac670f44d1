# Timing of a design assembled from the timing models of its units, and the timing model of the
# design itself. A unit's model holds its ports' setup and hold checks, its clock-to-output delays
# and its combinational input-to-output delays, as its netlist gives them. Composing models times
# every path that crosses a unit boundary against the period, however many units it passes.
#
# Environment:
#   DESIGN_NAME        top module of TIME_NETLIST
#   TIME_NETLIST       synthesized netlist, with the units as instances of their module
#   TIME_LIBS          standard cell and macro libraries
#   TIME_MODELS        timing models of the units instantiated in TIME_NETLIST (may be empty)
#   TIME_SDC           constraints
#   TIME_WIRE          wire delay in ps given to every net that a unit's port drives or loads
#   TIME_REPORT        worst slack by kind, written last, so that a run cut short leaves none
#   TIME_PAIRS         worst path between each pair of unit types (only with TIME_MODELS)
#   TIME_MODEL_OUT     where to write the model of DESIGN_NAME (optional)
#   TIME_WORK          folder for the wire delay file and the model check's inputs
#   TIME_MODEL_TOL     largest setup slack in ps by which a unit's model may exceed its netlist
#   TIME_WINDOW        slack in ps below which paths go into margins and the table (optional)

foreach lib $::env(TIME_LIBS) {
  read_liberty $lib
}
# The model cells' names are read from the files, because no library can be asked for its cells
# before a design is linked.
set model_cells {}
foreach lib $::env(TIME_MODELS) {
  read_liberty $lib
  set file [open $lib]
  foreach line [split [read $file] "\n"] {
    if {[regexp {^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)} $line -> name]} {
      lappend model_cells $name
    }
  }
  close $file
}
if {[llength $model_cells] < [llength $::env(TIME_MODELS)]} {
  error "assembly: fewer model cells than model files"
}
read_verilog $::env(TIME_NETLIST)

# An instance whose module has no model would otherwise become an empty black box, and every path
# through it would go untimed.
if {![link_design -no_black_boxes $::env(DESIGN_NAME)]} {
  error "$::env(DESIGN_NAME): an instance has no cell or model"
}
read_sdc $::env(TIME_SDC)

set design $::env(DESIGN_NAME)
set wire [expr {double($::env(TIME_WIRE))}]
set work $::env(TIME_WORK)
file mkdir $work

# UNIT INSTANCES
set unit_insts {}
foreach inst [get_cells *] {
  if {[get_property $inst ref_name] in $model_cells} {
    lappend unit_insts $inst
  }
}

# WIRES
# Each net that a unit's port drives or loads gets TIME_WIRE on every arc from its driver to a
# load, a port of this design included, for setup only: hold takes no wire delay, which is the
# earlier case. The clock stays ideal. The delays go in as interconnect delays of a delay file,
# because OpenSTA has no command that annotates one net arc.
proc sdf_name {pin_name} {
  # Instance names of the netlist may hold any character. OpenSTA gives a backslash of the name
  # doubled, so the name is unescaped first. Then every character that is not a letter, digit or
  # underscore is escaped, but for a trailing bus index of the port.
  set slash [string last / $pin_name]
  if {$slash < 0} {
    return $pin_name
  }
  set inst [regsub -all {\\(.)} [string range $pin_name 0 [expr {$slash - 1}]] {\1}]
  set port [regsub -all {\\(.)} [string range $pin_name [expr {$slash + 1}] end] {\1}]
  set escaped [regsub -all {([^A-Za-z0-9_])} $inst {\\\1}]
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*(\[[0-9]+\])?$} $port]} {
    set port [regsub -all {([^A-Za-z0-9_])} $port {\\\1}]
  }
  return "$escaped/$port"
}

set wire_arcs [dict create]
set port_directions [dict create]
foreach port [get_ports *] {
  dict set port_directions [get_full_name $port] [get_property $port direction]
}
set clock_net_names [lmap net [get_nets -quiet clk] {get_full_name $net}]
set nets_done [dict create]
foreach inst $unit_insts {
  foreach pin [get_pins -of_objects $inst] {
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    set net_name [get_full_name $net]
    if {$net_name in $clock_net_names || [dict exists $nets_done $net_name]} {
      continue
    }
    dict set nets_done $net_name 1

    # A port of this design on the net is its driver or a load.
    set drivers {}
    set loads {}
    if {[dict exists $port_directions $net_name]} {
      if {[dict get $port_directions $net_name] eq "input"} {
        lappend drivers $net_name
      } else {
        lappend loads $net_name
      }
    }
    foreach net_pin [get_pins -quiet -of_objects $net] {
      if {[get_property $net_pin direction] eq "output"} {
        lappend drivers [get_full_name $net_pin]
      } else {
        lappend loads [get_full_name $net_pin]
      }
    }
    foreach driver $drivers {
      foreach load $loads {
        dict set wire_arcs [list $driver $load] 1
      }
    }
  }
}
set wire_count [dict size $wire_arcs]
if {$wire_count > 0} {
  set sdf_file [file join $work wires.sdf]
  set sdf [open $sdf_file w]
  puts $sdf "(DELAYFILE\n(SDFVERSION \"3.0\")\n(DESIGN \"$design\")\n(DIVIDER /)\n(TIMESCALE 1ps)"
  puts $sdf "(CELL\n(CELLTYPE \"$design\")\n(INSTANCE)\n(DELAY\n(ABSOLUTE"
  foreach arc [dict keys $wire_arcs] {
    lassign $arc driver load
    puts $sdf [format "(INTERCONNECT %s %s (0.0::%.1f))" [sdf_name $driver] [sdf_name $load] $wire]
  }
  puts $sdf ")\n)\n)\n)"
  close $sdf
  read_sdf $sdf_file

  # The reader only warns on a pin it cannot find, so the annotated arcs are counted.
  with_output_to_variable annotation {
    report_annotated_delay -net -from_in_ports -to_out_ports
  }
  if {![regexp {\n\s+[0-9]+\s+([0-9]+)\s+[0-9]+\s*$} $annotation -> annotated] || $annotated != $wire_count} {
    error "wire on [expr {[info exists annotated] ? $annotated : 0}] of $wire_count unit net arcs"
  }
}
puts "units [llength $unit_insts], wire arcs $wire_count"

# PATH CLASSES
# Paths into a reset pin of a unit or of a register are reset paths, because the reset net gets
# its buffer tree only in layout. They are reported apart and not judged.
proc path_kind {path_end} {
  set role [$path_end check_role]
  if {[string match "*recovery*" $role] || [string match "*removal*" $role]} {
    return reset
  }
  if {[string match "*/rst_n" [get_full_name [$path_end pin]]]} {
    return reset
  }
  return data
}

# A path's start is the first pin after the clock port: a register's or unit's clock pin, or an
# input port. A pin's place is the unit type of its instance, "logic" for a standard cell of
# this netlist, or "port". A port is told apart first, because get_cells -of_objects gives a port
# every cell on its net.
proc path_start {path_end} {
  foreach pin [lreverse [[$path_end path] pins]] {
    if {[get_full_name $pin] ne "clk"} {
      return $pin
    }
  }
  return ""
}

proc place_of {pin} {
  if {$pin eq "" || [get_property $pin is_port]} {
    return port
  }
  set ref [get_property [lindex [get_cells -of_objects $pin] 0] ref_name]
  if {$ref in $::model_cells} {
    return $ref
  }
  return logic
}

# A model may give a port a setup slack above its netlist's by up to TIME_MODEL_TOL (its check
# fails beyond that), so a path through n unit instances must keep n times that as margin.
set tolerance [expr {double($::env(TIME_MODEL_TOL))}]
proc path_units {path_end} {
  set insts {}
  foreach pin [[$path_end path] pins] {
    if {[get_property $pin is_port]} {
      continue
    }
    set cells [get_cells -quiet -of_objects $pin]
    if {[llength $cells] > 0 && [get_property [lindex $cells 0] ref_name] in $::model_cells} {
      set name [get_full_name [lindex $cells 0]]
      if {$name ni $insts} {
        lappend insts $name
      }
    }
  }
  return [llength $insts]
}

# Margins and the table of places take every endpoint's worst path, or with TIME_WINDOW only
# those with less slack than that, which keeps a large unit's run short. A path above the window
# would need more units than any path passes to fail its margin.
set window_args {}
if {[info exists ::env(TIME_WINDOW)] && $::env(TIME_WINDOW) ne ""} {
  set window_args [list -slack_max $::env(TIME_WINDOW)]
}

# One data path into the margin and into the table of places. A pair counts each endpoint once.
proc take_path {path_end min_max} {
  if {[path_kind $path_end] ne "data"} {
    return
  }
  set slack [sta::time_sta_ui [$path_end slack]]
  set start [path_start $path_end]
  set end_name [get_full_name [$path_end pin]]
  set text "[get_full_name $start] to $end_name"
  if {$min_max eq "max"} {
    set margin [expr {$slack - $::tolerance * [path_units $path_end]}]
    if {$margin < 0} {
      dict set ::margin_failing $end_name 1
    }
    if {$::worst_margin eq "" || $margin < $::worst_margin} {
      set ::worst_margin $margin
      set ::margin_where "from $text"
    }
  }
  set key [list [place_of $start] [place_of [$path_end pin]] $min_max]
  if {![dict exists $::pair_endpoints $key $end_name]} {
    dict set ::pair_endpoints $key $end_name 1
    dict incr ::pair_count $key
  }
  if {![dict exists $::pair_worst $key] || $slack < [dict get $::pair_worst $key]} {
    dict set ::pair_worst $key $slack
    dict set ::pair_text $key $text
  }
}

# SLACK BY KIND AND PLACE
set results {}
set pair_worst [dict create]
set pair_count [dict create]
set pair_text [dict create]
set pair_endpoints [dict create]
foreach {check min_max} {setup max hold min} {
  # Worst slack of each kind from the worst 1000 endpoints of every path group, which hold more
  # data paths than a design has unit reset pins
  foreach kind {data reset} {
    set worst($kind) ""
    set where($kind) ""
    set failing($kind) 0
  }
  foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 1000 -endpoint_path_count 1 \
                      -sort_by_slack] {
    set kind [path_kind $path_end]
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst($kind) eq "" || $slack < $worst($kind)} {
      set worst($kind) $slack
      set where($kind) "from [get_full_name [path_start $path_end]] to [get_full_name [$path_end pin]]"
      set worst_end($kind) $path_end
    }
  }
  # A path end is freed by the next search.
  if {$min_max eq "max" && [llength $unit_insts] > 0 && $worst(data) ne ""} {
    set worst_units [path_units $worst_end(data)]
  }
  foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 100000000 -endpoint_path_count 1 \
                      -slack_max 0.0] {
    incr failing([path_kind $path_end])
  }

  set ::worst_margin ""
  set ::margin_where ""
  set ::margin_failing [dict create]
  if {[llength $unit_insts] > 0} {
    if {$min_max eq "max" && $worst(data) ne ""} {
      set ::worst_margin [expr {$worst(data) - $tolerance * $worst_units}]
      set ::margin_where $where(data)
    }
    foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 100000000 -endpoint_path_count 1 \
                        {*}$window_args] {
      take_path $path_end $min_max
    }
    # Without a window, every unit's own worst path to each endpoint as well, because an
    # endpoint's worst path hides the other units that reach it.
    if {[llength $window_args] == 0} {
      foreach inst $unit_insts {
        set clock_pin [get_pins -quiet [get_full_name $inst]/clk]
        if {$clock_pin eq ""} {
          continue
        }
        foreach path_end [find_timing_paths -from $clock_pin -path_delay $min_max -group_path_count 100000000 \
                            -endpoint_path_count 1] {
          take_path $path_end $min_max
        }
      }
    }
  }

  foreach kind {data reset} {
    if {$worst($kind) eq ""} {
      lappend results "$check $kind worst_slack none"
    } else {
      lappend results [format "%s %s worst_slack %.1f failing %d %s" $check $kind $worst($kind) \
        $failing($kind) $where($kind)]
    }
  }
  if {$min_max eq "max" && [llength $unit_insts] > 0} {
    if {$::worst_margin eq ""} {
      lappend results "setup data worst_margin none"
    } else {
      lappend results [format "setup data worst_margin %.1f failing %d tolerance %.1f %s" $::worst_margin \
        [dict size $::margin_failing] $tolerance $::margin_where]
    }
  }
}

# PAIRS OF UNIT TYPES
if {[info exists ::env(TIME_PAIRS)] && [llength $unit_insts] > 0} {
  # An endpoint's worst hold path can start elsewhere than its worst setup path, so a pair may
  # have hold paths only. Such a pair is listed last.
  set pairs {}
  foreach key [dict keys $pair_worst] {
    set pair [lrange $key 0 1]
    if {$pair ni $pairs} {
      lappend pairs $pair
    }
  }
  set rows {}
  foreach pair $pairs {
    set max_key [list {*}$pair max]
    lappend rows [list {*}$pair [expr {[dict exists $pair_worst $max_key] ? [dict get $pair_worst $max_key] : 1e9}]]
  }
  set report [open $::env(TIME_PAIRS) w]
  puts $report "Data paths by launching and capturing unit, $wire ps of wire on every net of a unit's port"
  if {[llength $window_args] > 0} {
    puts $report "Paths with less than $::env(TIME_WINDOW) ps of setup or hold slack only"
  }
  puts $report [format "%-22s %-22s %9s %9s %9s %9s  %s" launch capture "setup ps" "hold ps" "setup" "hold" \
    "worst setup path"]
  puts $report [format "%-22s %-22s %9s %9s %9s %9s" "" "" "" "" endpoints endpoints]
  foreach row [lsort -real -index 2 $rows] {
    lassign $row launch capture
    set values {}
    foreach min_max {max min} {
      set key [list $launch $capture $min_max]
      if {[dict exists $pair_worst $key]} {
        lappend values [format %.1f [dict get $pair_worst $key]] [dict get $pair_count $key]
      } else {
        lappend values - 0
      }
    }
    lassign $values setup setup_count hold hold_count
    set max_key [list $launch $capture max]
    set text [expr {[dict exists $pair_text $max_key] ? [dict get $pair_text $max_key] : "-"}]
    puts $report [format "%-22s %-22s %9s %9s %9d %9d  %s" $launch $capture $setup $hold $setup_count $hold_count \
      $text]
  }
  close $report
}

# MODEL
# The model is written from this design as timed above, with its units' models and wires. For
# its check (model_check.tcl) this run also writes the worst setup and hold slack through each
# port (ports.txt) and a wrapper that holds only the model (model_wrapper.v).
if {[info exists ::env(TIME_MODEL_OUT)]} {
  set ports {}
  # The clock is ideal and the reset is not judged. A port whose net reaches no cell and no other
  # port is untimed, which the netlist gives as a finite slack and the model as none. A port wired
  # straight to another port is a timed path in both.
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if {$name in {clk rst_n}} {
      continue
    }
    set net [get_nets -quiet $name]
    if {$net eq "" || ([llength [get_pins -quiet -of_objects $net]] == 0
                       && [llength [get_ports -quiet -of_objects $net]] < 2)} {
      lappend ports [list $name none none]
    } else {
      lappend ports [list $name [get_property $port slack_max] [get_property $port slack_min]]
    }
  }
  write_timing_model -library_name ${design}_model -cell_name $design $::env(TIME_MODEL_OUT)

  # The wrapper has the design's port list and declarations, read from the netlist's header,
  # which ends at the first statement that declares no port.
  set netlist [open $::env(TIME_NETLIST)]
  set header ""
  set declarations {}
  set in_header 1
  while {[gets $netlist line] >= 0} {
    if {$header eq "" && ![regexp {^\s*module\s} $line]} {
      continue
    }
    if {$in_header} {
      append header $line
      if {[string first ";" $line] >= 0} {
        set in_header 0
      }
    } elseif {[regexp {^\s*(input|output|inout)\s} $line]} {
      lappend declarations [string trim $line]
    } elseif {[string trim $line] ne ""} {
      break
    }
  }
  close $netlist
  if {![regexp "^\\s*module\\s+$design\\s*\\((\[^)\]*)\\)\\s*;" $header -> port_list] || [llength $declarations] == 0} {
    error "model check: no header of module $design in $::env(TIME_NETLIST)"
  }
  set names [lmap name [split $port_list ","] {string trim $name}]
  set wrapper_file [file join $work model_wrapper.v]
  set wrapper [open $wrapper_file w]
  puts $wrapper "module ${design}_wrapper([join $names {, }]);"
  foreach declaration $declarations {
    puts $wrapper "  $declaration"
  }
  puts $wrapper "  $design u_model ([join [lmap name $names {format ".%s(%s)" $name $name}] {, }]);"
  puts $wrapper "endmodule"
  close $wrapper

  set port_file [open [file join $work ports.txt] w]
  foreach row $ports {
    puts $port_file $row
  }
  close $port_file
}

set report [open $::env(TIME_REPORT) w]
puts $report "units [llength $unit_insts] wire_ps $wire wire_arcs $wire_count"
foreach line $results {
  puts $report $line
}
close $report
