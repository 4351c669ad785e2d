# Vector-memory macros of the load-store unit in two flanks, left and right, with the logic
# between them. The four columns of a bank sit side by side, so that the CSR line row of a bank
# reaches all four address pins in a short wire from its ports.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# GRID
set margin 4.0
set column_gap 8.0                 ;# room for pin access and the last gates of each column
set banks_per_band 2
set bands 4
set x_step 0.432                   ;# placement sites and routing tracks
set y_step 2.16

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# MACROS BY BANK AND COLUMN
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ne "fakeram7_2048x39"} {
    continue
  }
  if {![regexp {g_bank\\?\[([0-9]+)\\?\]\.u_bank\.g_col\\?\[([0-9]+)\\?\]} [$inst getName] -> bank column]} {
    utl::error FLW 901 "Vector-memory macro [$inst getName] has no bank and column in its name."
  }
  lappend macros [list $bank $column [$inst getName]]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
}
if {[llength $macros] != 64} {
  utl::error FLW 902 "Expected 64 vector-memory macros, found [llength $macros]."
}

set band_gap [expr {($core_uy - $core_ly - 2 * $margin - $bands * $height) / ($bands - 1)}]
if {$band_gap < 0} {
  utl::error FLW 903 "The core is too short for $bands bands of vector-memory macros."
}

# PLACEMENT
# Banks 0 to 7 go on the left flank turned MY, banks 8 to 15 on the right flank in R0, so that
# the pins of every macro face the logic in the middle.
foreach macro $macros {
  lassign $macro bank column name
  set flank [expr {$bank / 8}]
  set band [expr {($bank % 8) / $banks_per_band}]
  set slot [expr {($bank % $banks_per_band) * 4 + $column}]
  set offset [expr {$margin + $slot * ($width + $column_gap)}]
  if {$flank == 0} {
    set x [snap [expr {$core_lx + $offset}] $x_step]
    set orient MY
  } else {
    set x [snap [expr {$core_ux - $offset - $width}] $x_step]
    set orient R0
  }
  set y [snap [expr {$core_ly + $margin + $band * ($height + $band_gap)}] $y_step]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient -exact
}
