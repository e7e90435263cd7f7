# Tag array macros of rl_l2_pipe_stage, placed by hand for a die of 110 x 110 um

# Back-to-back pairs with their pins outward, so that every pin edge faces at
# least 12 um of standard cells, and no macro comes within 13 um of a port edge.
# The last column has no partner and keeps its pins to the left.
set slots {
  {14 14 R0} {22.36 14 MY} {47 14 R0} {55.36 14 MY} {80 14 R0} {88.36 14 MY}
  {14 68 R0} {22.36 68 MY} {47 68 R0} {55.36 68 MY} {80 68 R0}
}

set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![regexp {^u_tags/.*g_col\\?\[(\d+)\\?\]} [$inst getName] -> column]} {
      error "rl_l2_pipe_stage_macros: [$inst getName] is not a tag array column"
    }
    lappend macros [list $column [$inst getName]]
  }
}
if {[llength $macros] != [llength $slots]} {
  error "rl_l2_pipe_stage_macros: [llength $macros] macros for [llength $slots] slots"
}
set macros [lsort -integer -index 0 $macros]

foreach macro $macros slot $slots {
  lassign $slot x y orientation
  place_macro -macro_name [lindex $macro 1] -location [list $x $y] -orientation $orientation
}
