set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set left [expr { [$core xMin] / $dbu + 2.0 }]
set bottom [expr { [$core yMin] / $dbu + 2.0 }]
set right [expr { [$core xMax] / $dbu - 2.0 - 33.25 }]
set top [expr { [$core yMax] / $dbu - 2.0 - 46.8 }]
set middle [expr { ($left + $right) / 2.0 }]

proc place_ram { unit tile x y orientation } {
  set name [string map [list UNIT $unit TILE $tile] {UNIT.g_macro.g_row\[0\].g_col\[0\].TILE.u_ram}]
  place_macro -macro_name $name -location [list [format %.3f $x] [format %.3f $y]] \
    -orientation $orientation
}

# BOTTOM ROW
# In R0 a tile has its pins on the left edge and its clock pin at the top. Each tile turns its
# pins to open core and its clock pin to the middle of the core, so that the clock tree does
# not run along the die edge to reach it.
place_ram u_op1 g_64x256 $left $bottom MY
place_ram u_ld g_64x256 $middle $bottom R0
place_ram u_op0 g_64x256 $right $bottom R0

# TOP ROW
place_ram u_lc0 g_64x256 $left $top R180
place_ram u_lw g_64x64 [expr { $middle + 16.0 }] [expr { $top + 46.8 - 28.0 }] MX
place_ram u_lc1 g_64x256 $right $top MX
