# ARGUMENTS
# output folder, design file list, top module, then NAME=VALUE parameters of the top and the
# names of modules that are kept as black boxes
set out_dir [lindex $argv 0]
set file_list [lindex $argv 1]
set top [lindex $argv 2]
set params {}
set boxes {}
foreach word [lrange $argv 3 end] {
  if {[string first = $word] >= 0} {
    lappend params $word
  } else {
    lappend boxes $word
  }
}
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set threads [expr {[info exists ::env(SYN_THREADS)] ? $::env(SYN_THREADS) : 8}]

# LIBRARIES
# The first file sets the time unit, so the standard cells go ahead of the macros.
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [lsort [concat [glob $lib_dir/fakeram*.lib] [glob $lib_dir/fakeregfile*.lib]]]
read_liberty {*}$cell_libs {*}$macro_libs

# Timing models of the black boxes, where the make include gives them, so that the logic around
# them is built for their pin loads and times
if {[info exists ::env(SYN_BOX_MODELS)] && $::env(SYN_BOX_MODELS) ne ""} {
  read_liberty {*}$::env(SYN_BOX_MODELS)
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_thread_count $threads
set_design_rules -same_polarity

# Data nets that fan out to many registers get their buffer trees here rather than in layout,
# so that the written netlist can be timed on its own.
set_layout_estimate -figures {pin_trees 16}

# DESIGN
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file

set read_args [list -top $top -ignore_assertions]
foreach param $params {
  lappend read_args -parameter $param
}
foreach box $boxes {
  lappend read_args -blackbox $box
}
read_rtl {*}$read_args {*}$sources
link_design $top
read_sdc syn/cm_top.sdc

synthesize -stages $out_dir/stages

# REPORTS
write_netlist $out_dir/netlist.v
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_wns -max > $out_dir/slack.rpt
report_tns -max >> $out_dir/slack.rpt
report_worst_slack -max >> $out_dir/slack.rpt
report_worst_slack -min >> $out_dir/slack.rpt
report_checks -path_delay max -group_path_count 2000 -format end > $out_dir/endpoints.rpt
report_checks -path_delay max -path_count 20 > $out_dir/paths.rpt
report_estimate -path_count 20 > $out_dir/estimate.rpt
report_check_types -max_slew -max_capacitance -violators > $out_dir/drv.rpt
