# Data array macros of rl_l1_data, placed by hand as two back-to-back pairs
# stacked in one column, pins outward, so that each pin edge of 523 signal pins faces
# a channel of about 30 um of standard cells and no macro sits under a port edge

# Lower left corner of each pair in um, for a die of 130 x 210 um
set pair_origins {
  {31 15}
  {31 111}
}
set macro_width 33.25

set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
if {[llength $macros] != 2 * [llength $pair_origins]} {
  error "rl_l1_data_macros: [llength $macros] macros for [llength $pair_origins] pairs"
}
set macros [lsort $macros]

# Pins face left on R0 and right on MY
set index 0
foreach origin $pair_origins {
  lassign $origin x y
  place_macro -macro_name [lindex $macros $index] -location [list $x $y] -orientation R0
  place_macro -macro_name [lindex $macros [expr {$index + 1}]] \
    -location [list [expr {$x + $macro_width}] $y] -orientation MY
  incr index 2
}
