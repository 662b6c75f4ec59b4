# the multiplier's units over its core: the stores in a column on each side,
# each store beside its next store, and the final stage, the quotient
# datapath, the accumulator, the controller and the lanes between them
set block [ord::get_db_block]
set core [$block getCoreArea]
set x0 [ord::dbu_to_microns [$core xMin]]
set y0 [ord::dbu_to_microns [$core yMin]]
set x1 [ord::dbu_to_microns [$core xMax]]
set y1 [ord::dbu_to_microns [$core yMax]]
set edge 5

proc macro_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

# a column of macros from the bottom of the core to its top, evenly spaced
proc place_column {names x y0 y1} {
  set heights 0
  foreach name $names {
    set heights [expr {$heights + [lindex [macro_size $name] 1]}]
  }
  set gap [expr {($y1 - $y0 - $heights) / ([llength $names] - 1)}]
  set y $y0
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y]
    set y [expr {$y + [lindex [macro_size $name] 1] + $gap}]
  }
}

# a row of macros centred on x, from left to right
proc place_row {names x y gap} {
  set widths [expr {$gap * ([llength $names] - 1)}]
  foreach name $names {
    set widths [expr {$widths + [lindex [macro_size $name] 0]}]
  }
  set left [expr {$x - $widths / 2}]
  foreach name $names {
    place_macro -macro_name $name -location [list $left $y]
    set left [expr {$left + [lindex [macro_size $name] 0] + $gap}]
  }
}

# stores
set store_w [lindex [macro_size {g_store[0].u_store}] 0]
place_column {{g_store[2].g_next.u_next} {g_store[2].u_store} {g_store[0].u_store} {g_store[1].u_store}
  {g_store[1].g_next.u_next}} [expr {$x0 + $edge}] [expr {$y0 + $edge}] [expr {$y1 - $edge}]
place_column {{g_store[4].g_next.u_next} {g_store[4].u_store} {g_store[3].u_store} {g_store[3].g_next.u_next}} \
  [expr {$x1 - $edge - $store_w}] [expr {$y0 + $edge}] [expr {$y1 - $edge}]

# the datapath between the columns
set middle [expr {($x0 + $x1) / 2}]
set fin_h [lindex [macro_size u_fin] 1]
place_row {u_fin} $middle [expr {$y1 - $edge - $fin_h}] 0
set quot_h [lindex [macro_size u_quot] 1]
place_row {u_quot u_accum} $middle [expr {$y1 - $edge - $fin_h - 30 - $quot_h}] 30
set lane_h [lindex [macro_size {g_lane[0].u_xy}] 1]
place_row {{g_lane[0].u_xy} {g_lane[1].u_xy} {g_lane[2].u_xy} {g_lane[3].u_xy}} $middle \
  [expr {$y0 + $edge}] 20
place_row {{g_lane[0].u_tn} {g_lane[1].u_tn} {g_lane[2].u_tn} {g_lane[3].u_tn}} $middle \
  [expr {$y0 + $edge + $lane_h + 20}] 20
place_row {u_ctrl} $middle [expr {$y0 + $edge + 2 * $lane_h + 60}] 0
