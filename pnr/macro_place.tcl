# SRAM macros in a column at the lower left corner of the core, each kept a
# halo away from the core edge and from the next one
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set halo 10.0
set x [expr {[$core xMin] / double($dbu) + $halo}]
set y [expr {[$core yMin] / double($dbu) + $halo}]
set row_pitch 2.16
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [$block getInsts]] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + $height + 2 * $halo}]
}
