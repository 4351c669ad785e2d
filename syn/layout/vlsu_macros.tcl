# The 64 vector-memory columns stand in a bottom and a top row of 32, with the logic in the band
# between them. A column's pins lie on one long edge, so the columns go in pairs that face each
# other across a channel, with 1 um between the backs of two pairs. The core area in config.mk
# sets the band.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

# GEOMETRY (um)
set column_width 20.33
set column_height 166.6
set channel 6.0
set gap 1.0
set pair_pitch [expr {2 * $column_width + $channel + $gap}]
set row_offset 1.08
set site_width 0.054
set row_height 0.27

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# PLACEMENT
# Column k of the unit is bank k/4, column k%4. The first column of a pair is mirrored so that
# its pins face the channel.
for {set row 0} {$row < 2} {incr row} {
  if {$row == 0} {
    set y [snap [expr {$core_bottom + $row_offset}] $row_height]
  } else {
    set y [snap [expr {$core_top - $column_height - $row_offset}] $row_height]
  }
  for {set pair 0} {$pair < 16} {incr pair} {
    foreach side {0 1} {
      set column [expr {$row * 32 + $pair * 2 + $side}]
      set name "u_unit.g_bank\\\[[expr {$column / 4}]\\\].u_bank.g_col\\\[[expr {$column % 4}]\\\].u_ram.u_macro"
      set x [snap [expr {$core_left + $gap / 2.0 + $pair * $pair_pitch + $side * ($column_width + $channel)}] $site_width]
      set orientation [expr {$side == 0 ? "MY" : "R0"}]
      place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    }
  }
}
