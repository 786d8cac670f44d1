# The macro placer turned some playout macros over (MX, MY), and the router left several hundred
# violations on M4 along the pin edges of those macros. The macros are placed here instead,
# unturned, in columns with their pin edges facing free space.
set macro_pitch_x 36.0
set macro_pitch_y 33.888
set macro_origin_x 11.648
set macro_origin_y 2.304

set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set rows [expr {int(ceil(sqrt([llength $macros])))}]

set index 0
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  place_macro -macro_name [$inst getName] -orientation R0 \
    -location [list [expr {$macro_origin_x + $column * $macro_pitch_x}] [expr {$macro_origin_y + $row * $macro_pitch_y}]]
  incr index
}
