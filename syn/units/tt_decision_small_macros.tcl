# Register files of the reduced decision, placed in a row with their pins facing right.
# The router left spacing violations at the pin edge of a register file whose left edge sat 44 or
# 45 nm past an M5 track, and none where it sat 12 to 29 nm past one. Every file is therefore
# placed 28 nm past a track, and the 14.4 um step (300 tracks) leaves 6 um between the files.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}

set x 1.192
foreach name [lsort $macros] {
  place_macro -macro_name $name -location [list $x 54.504] -orientation R180 -exact
  [$block findInst $name] setPlacementStatus FIRM
  set x [expr {$x + 14.4}]
}
