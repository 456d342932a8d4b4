# The six macros of a 256-bit tile, four banks of the Y staging and two of the
# H staging, share their write data and are placed together, one group on each
# side. Spread round the edge, they had one register drive macros on opposite
# sides, and on the worst path the placement estimate of such a wire was 35 ps
# slower than the routed wire, which left hold at the macro short at the fast
# corner.
set banks {
  {u_lane_feeder.u_staging 0} {u_lane_feeder.u_staging 1}
  {u_lane_feeder.u_staging 2} {u_lane_feeder.u_staging 3}
  {u_lane_feeder.u_hstaging 0} {u_lane_feeder.u_hstaging 1}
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
