# The six macros of a 256-bit tile, four banks of the Y staging and two of the
# H staging, share their write data and are placed together, one group on each
# side, as in the 16-layer lane feeder. Spread round the edge by the macro
# placer, such macros left hold at the macro short at the fast corner there.
set banks {
  {u_staging 0} {u_staging 1} {u_staging 2} {u_staging 3}
  {u_hstaging 0} {u_hstaging 1}
}

proc macro_name {staging bank tile} {
  format {%s.g_bank\[%d\].u_ram.g_macro.g_bank\[0\].g_tile\[%d\].g_shallow.u_macro} \
    $staging $bank $tile
}

# tile, first corner, step and orientation, pins facing the core
set groups {
  {0 2.2 75.0 0 47.376 MY}
  {1 398.7 75.0 0 47.376 R0}
  {2 92.0 2.3 43.385 0 R0}
  {3 92.0 385.2 43.385 0 R0}
}

foreach group $groups {
  lassign $group tile x y step_x step_y orientation
  foreach bank $banks {
    lassign $bank staging index
    place_macro -macro_name [macro_name $staging $index $tile] -location [list $x $y] \
      -orientation $orientation
    set x [expr {$x + $step_x}]
    set y [expr {$y + $step_y}]
  }
}
