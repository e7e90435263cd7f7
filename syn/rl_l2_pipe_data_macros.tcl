# Data and byte-valid array macros of rl_l2_pipe_data, placed by hand for a
# die of 205 x 205 um, as two back-to-back pairs of data columns stacked in
# one column with pins outward, and the byte-valid array beside the upper pair
# with its pins facing the wide channel on the right of the lower pair

# Lower left corner of each data pair in um
set pair_origins {
  {35 15}
  {35 106}
}
set macro_width 33.25
set byte_valid_slot {150 106 R0}

set data {}
set byte_valid {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set name [$inst getName]
    if {[regexp {^g_col\\?\[(\d+)\\?\]\.u_data/} $name -> column]} {
      lappend data [list $column $name]
    } elseif {[string match u_byte_valid/* $name]} {
      lappend byte_valid $name
    } else {
      error "rl_l2_pipe_data_macros: $name is neither a data column nor the byte-valid array"
    }
  }
}
if {[llength $data] != 2 * [llength $pair_origins] || [llength $byte_valid] != 1} {
  error "rl_l2_pipe_data_macros: [llength $data] data and [llength $byte_valid] byte-valid macros"
}
set data [lsort -integer -index 0 $data]

# Pins face left on R0 and right on MY
set index 0
foreach origin $pair_origins {
  lassign $origin x y
  place_macro -macro_name [lindex $data $index 1] -location [list $x $y] -orientation R0
  place_macro -macro_name [lindex $data [expr {$index + 1}] 1] \
    -location [list [expr {$x + $macro_width}] $y] -orientation MY
  incr index 2
}

lassign $byte_valid_slot x y orientation
place_macro -macro_name [lindex $byte_valid 0] -location [list $x $y] -orientation $orientation
