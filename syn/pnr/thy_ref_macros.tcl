# Library macro array of thy_ref

# Macro and channel sizes in um
set macro_width 33.25
set macro_height 84.0
set channel 28.0
set back_gap 4.0
set row_gap 6.0
set site_width 0.054
set row_height 0.270

proc snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

# Center the array of four column pairs in the core
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set pair_pitch [expr {2 * $macro_width + $channel + $back_gap}]
set array_width [expr {4 * $pair_pitch - $back_gap}]
set array_height [expr {4 * $macro_height + 3 * $row_gap}]
set left [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu - $array_width / 2.0}]
set bottom [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu - $array_height / 2.0}]

# Give each bank four columns and each pair of columns one pin channel.
# The pins sit on the macro's left edge, so the left column of a pair is
# mirrored to face the channel.
for {set bank 0} {$bank < 2} {incr bank} {
  for {set tile 0} {$tile < 16} {incr tile} {
    set column [expr {4 * $bank + $tile / 4}]
    set row [expr {$tile % 4}]
    set pair [expr {$column / 2}]
    set side [expr {$column % 2}]
    set x [expr {$left + $pair * $pair_pitch + $side * ($macro_width + $channel)}]
    set y [expr {$bottom + $row * ($macro_height + $row_gap)}]
    set orientation [expr {$side == 0 ? "MY" : "R0"}]
    set name "u_ref.g_bank\\\[$bank\\\].u_bank.g_macro.g_tile\\\[$tile\\\].g_256.u_ram"
    puts "macros: $name at [snap $x $site_width] [snap $y $row_height] $orientation"
    place_macro -macro_name $name -location [list [snap $x $site_width] [snap $y $row_height]] \
      -orientation $orientation
  }
}
