# Register files of the output queue, placed side by side with their pins facing right.
# The first layout after the record read change left 314 spacing violations at the pin edge of the
# file whose left edge the macro placer had put 45 nm past an M5 track. Both files are therefore
# placed 28 nm past a track, as in the reduced decision, 6 um apart.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}

set x 1.192
foreach name [lsort $macros] {
  place_macro -macro_name $name -location [list $x 26.472] -orientation R180 -exact
  [$block findInst $name] setPlacementStatus FIRM
  set x [expr {$x + 14.4}]
}
