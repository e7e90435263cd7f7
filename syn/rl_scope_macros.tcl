# Parking table macros of rl_scope in back-to-back pairs, pin edges outwards

# Lower left corner of each pair in um, for a die of 110 x 110 um
set pair_origins {
  {14 14} {47 14} {80 14}
  {30 66} {63 66}
}
set macro_width 8.36

set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![regexp {g_col\\?\[(\d+)\\?\]} [$inst getName] -> column]} {
      error "rl_scope_macros: no column in [$inst getName]"
    }
    lappend macros [list $column [$inst getName]]
  }
}
if {[llength $macros] != 2 * [llength $pair_origins]} {
  error "rl_scope_macros: [llength $macros] macros for [llength $pair_origins] pairs"
}
set macros [lsort -integer -index 0 $macros]

# Pins face left on R0 and right on MY
set index 0
foreach origin $pair_origins {
  lassign $origin x y
  place_macro -macro_name [lindex $macros $index 1] -location [list $x $y] -orientation R0
  place_macro -macro_name [lindex $macros [expr {$index + 1}] 1] \
    -location [list [expr {$x + $macro_width}] $y] -orientation MY
  incr index 2
}
