# The one macro of the reduced bank sits at the left core edge, mirrored so that its pins face
# the logic. Placed by the macro placer, it faced the die edge and every one of its nets crossed
# the macro on M6, where global routing did not converge.
set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set x [expr {ceil(([$core xMin] / double($dbu) + 3.0) / 0.054) * 0.054}]
set y [expr {ceil(([$core yMin] / double($dbu) + 8.0) / 2.16) * 2.16}]

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
  }
}
