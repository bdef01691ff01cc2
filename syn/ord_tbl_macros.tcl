# macro columns of brg_ord_tbl
# The pins of fakeregfile_128x64 are all on its left edge, so the macros stand in
# columns of four whose pin edges face a channel of cell rows. A pair of columns
# shares one channel, with the left column mirrored. The backs of neighboring groups
# face each other across their halos. The rows above and below the columns join the
# channels, and the die holds little else, because the memory of detailed routing
# grows with the area of the rows.

set halo 2.0
set back_gap 4.104
set column_pitch 37.632
set column_macros 4

proc table_macros { table rows } {
  set names {}
  foreach row $rows {
    lappend names "$table.g_macros.g_row\[$row\].g_col\[0\].u_macro.g_128x64.u_macro"
  }
  return $names
}

proc flag_macros { banks_and_copies } {
  set names {}
  foreach {bank copy} $banks_and_copies {
    lappend names "u_flags.g_bank\[$bank\].g_copy\[$copy\].u_ram.g_macros.g_row\[0\].g_col\[0\].u_macro.g_128x64.u_macro"
  }
  return $names
}

# groups from left to right, each one or two columns listed from the bottom
# A single column is mirrored and faces its channel on the right. The lookup copies of
# the flag banks sit between the two lookup tables.
set groups [list \
  [list [table_macros u_disp_upd {0 1 2 3}] [table_macros u_disp_upd {4 5 6 7}]] \
  [list [table_macros u_disp_lk {0 1 2 3}] [table_macros u_disp_lk {4 5 6 7}]] \
  [list [flag_macros {0 3 1 3 2 3 0 0}]] \
  [list [flag_macros {1 0 2 0 0 1 1 1}] [flag_macros {2 1 0 2 1 2 2 2}]] \
  [list [table_macros u_ret_lk {0 1 2 3}] [table_macros u_ret_lk {4 5 6 7}]] \
  [list [table_macros u_ret_dec {0 1 2 3}] [table_macros u_ret_dec {4 5 6 7}]]]

# geometry
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_width [expr {[$core dx] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]
set master [[ord::get_db] findMaster fakeregfile_128x64]
set macro_width [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]

# The channel is what the core width leaves after the macros and the halos. A pair
# ends with the back of its right column, and a single column with its channel.
set num_columns 0
set num_backs 0
foreach group [lrange $groups 0 end-1] {
  if {[llength $group] == 2} {
    incr num_backs
  }
}
foreach group $groups {
  incr num_columns [llength $group]
}
set num_groups [llength $groups]
set channel [expr {($core_width - 2 * $halo - $num_columns * $macro_width \
  - $num_backs * $back_gap) / $num_groups}]
set stack_height [expr {($column_macros - 1) * $column_pitch + $macro_height}]
if {$channel < 2 * $halo + 4.0 || $core_height < $stack_height + 2 * $halo} {
  error "ord_tbl_macros: the core of $core_width by $core_height um is too small"
}
puts "ord_tbl_macros: channels of [format %.3f $channel] um between the pin edges"

# The netlist escapes the brackets of the instance names.
set macros [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set macros [string map {\\ {}} [$inst getName]] [$inst getName]
  }
}

# placement
# Origins are kept on the 0.054 um sites across and on the 0.048 um M4 tracks of the
# pins upward.
set bottom [expr {round(($core_y + ($core_height - $stack_height) / 2) / 0.048) * 0.048}]
set x [expr {$core_x + $halo}]
foreach group $groups {
  set orientations [lrange {MY R0} 0 [llength $group]-1]
  foreach column $group orientation $orientations {
    set column_x [expr {$core_x + round(($x - $core_x) / 0.054) * 0.054}]
    set y $bottom
    foreach name $column {
      place_macro -macro_name [dict get $macros $name] -location [list $column_x $y] \
        -orientation $orientation -exact
      set y [expr {$y + $column_pitch}]
    }
    set x [expr {$x + $macro_width + $channel}]
  }
  if {[llength $group] == 2} {
    set x [expr {$x - $channel + $back_gap}]
  }
}
