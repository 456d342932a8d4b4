# RAM columns of the 8-user interpolator's layout on its 292.6 um die, as
# left edge, middle height, orientation and the RAMs from the bottom up.
# The lower left column is moved to the edge and turned to face the core.
# Left at 12 um with its pins to the edge, as there, it left four macros'
# pins and the edge's ports a channel of 19 um, and global routing failed.
set columns {
  {2.187 219.480 MY {{1 1}}}
  {2.187 61.464 MY {{3 1} {3 0}}}
  {55.437 230.736 R0 {{1 0} {0 0}}}
  {98.822 183.504 R0 {{2 0} {0 1}}}
  {142.207 169.560 R0 {{2 1}}}
}
set scale [expr {500.0 / 292.626}]

# Each RAM is two macros here, one above the other, so every column keeps its
# place on the larger die and grows about its middle.
set macro_pitch 47.376
foreach column $columns {
  lassign $column left middle orientation rams
  set height [expr {2 * [llength $rams] * $macro_pitch}]
  set y [expr {$middle * $scale - $height / 2}]
  foreach ram $rams {
    lassign $ram unit half
    foreach tile {0 1} {
      set name [format {u_ipu.g_unit\[%d\].g_half\[%d\].u_ram.g_macro.g_bank\[0\].g_tile\[%d\].g_shallow.u_macro} \
        $unit $half $tile]
      place_macro -macro_name $name -location [list [expr {$left * $scale}] $y] -orientation $orientation
      set y [expr {$y + $macro_pitch}]
    }
  }
}
