# The two macros of a column face each other across a channel with cell rows, so the
# read mux, the write data and the mask ties of a bit sit at the height of its pins.

set channel $::env(BRG_MACRO_CHANNEL)
set gap [expr { 2 * [lindex $::env(MACRO_PLACE_HALO) 0] }]
set tier_gap $::env(BRG_MACRO_TIER_GAP)

# macros by row and column
set macros {}
set columns 0
foreach inst [find_macros] {
  if { ![regexp {g_row\\?\[([0-9]+)\\?\]\.g_col\\?\[([0-9]+)\\?\]} [$inst getName] -> row column] } {
    error "macro_place_2p.tcl: [$inst getName] is not a macro of the RAM array"
  }
  if { $row > 1 } {
    error "macro_place_2p.tcl: [$inst getName] is in a third row"
  }
  dict set macros $row $column $inst
  set columns [expr { max($columns, $column + 1) }]
}
foreach row {0 1} {
  for { set column 0 } { $column < $columns } { incr column } {
    if { ![dict exists $macros $row $column] } {
      error "macro_place_2p.tcl: no macro in row $row, column $column"
    }
  }
}

# size of a pair and of the array
set master [[dict get $macros 0 0] getMaster]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
set pair [expr { 2 * $width + $channel }]

set core [[ord::get_db_block] getCoreArea]
set core_x [expr { double([$core xMin]) / $dbu }]
set core_y [expr { double([$core yMin]) / $dbu }]
set core_width [expr { double([$core dx]) / $dbu }]
set core_height [expr { double([$core dy]) / $dbu }]

set per_tier [expr { int(($core_width + $gap) / ($pair + $gap)) }]
if { $per_tier < 1 } {
  error "macro_place_2p.tcl: a pair of $pair um does not fit the core"
}
set tiers [expr { ($columns + $per_tier - 1) / $per_tier }]
set per_tier [expr { ($columns + $tiers - 1) / $tiers }]
set array_width [expr { $per_tier * $pair + ($per_tier - 1) * $gap }]
set array_height [expr { $tiers * $height + ($tiers - 1) * $tier_gap }]
if { $array_height > $core_height } {
  error "macro_place_2p.tcl: $tiers tiers need $array_height um, the core has $core_height um"
}

# Positions are rounded to 0.048 um, the pitch of the M4 tracks on which the pins lie
# and of the M5 tracks.
proc macro_place_2p_snap { value } {
  return [expr { round($value / 0.048) * 0.048 }]
}

set left [expr { $core_x + ($core_width - $array_width) / 2 }]
set bottom [expr { $core_y + ($core_height - $array_height) / 2 }]

# row 0 on the left with its pins to the right, row 1 on the right
for { set column 0 } { $column < $columns } { incr column } {
  set tier [expr { $column / $per_tier }]
  set slot [expr { $column % $per_tier }]
  set x [expr { $left + $slot * ($pair + $gap) }]
  set y [macro_place_2p_snap [expr { $bottom + $tier * ($height + $tier_gap) }]]
  place_macro -macro_name [[dict get $macros 0 $column] getName] \
    -location [list [macro_place_2p_snap $x] $y] -orientation MY
  place_macro -macro_name [[dict get $macros 1 $column] getName] \
    -location [list [macro_place_2p_snap [expr { $x + $width + $channel }]] $y] -orientation R0
}
