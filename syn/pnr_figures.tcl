# Layout figures for syn/pnr_report.py, one per line, after the final report
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set path $::env(REPORTS_DIR)/6_rl_figures.rpt
set out [open $path w]

# Cells, macros and area
set cells 0
set physical 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} ||
             [string match ENDCAP* [$master getType]]} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
puts $out [format "cells %d" $cells]
puts $out [format "physical %d" $physical]
puts $out [format "macros %d" $macros]
puts $out [format "die %.1f %.1f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "macro_area %.1f" $macro_area]
if {$core_area > 0} {
  puts $out [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
} else {
  puts $out "utilization unknown, no core area"
}

# Signal nets with two or more pins, and how many of them carry wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out [format "nets %d routed %d" $nets $routed]

# Smallest clock latency at the flops of the routed tree, over both corners
source [file join [file dirname [info script]] pnr_latency.tcl]
set smallest [rl_smallest_clock_latency]
if {$smallest eq ""} {
  puts $out "clock_latency unknown"
} else {
  puts $out [format "clock_latency %.1f" $smallest]
}

# Worst setup and hold slack per corner
set hold_given {}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  dict set hold_given $corner $hold
  puts $out [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Hold with the routed tree's latency on the unit's inputs
# The clock tree step gave these inputs a latency from the unrouted tree, and
# routing can shorten the tree. We time hold again with the smaller of the two
# latencies, then put the clock tree step's input delays back, because the
# flow's images after this script still read the timing.
set io_latency ""
set io_path $::env(REPORTS_DIR)/4_rl_io_latency.rpt
if {[file readable $io_path]} {
  set in [open $io_path]
  regexp {^io_latency (-?[0-9.]+)$} [string trim [read $in]] -> io_latency
  close $in
}
if {$io_latency eq "" || $smallest eq ""} {
  puts $out "retimed unknown, no input latency from the clock tree step or no routed latency"
} else {
  set period [get_property [get_clocks i_clk] period]
  set inputs [rl_unit_inputs]
  set latency [expr {min($io_latency, $smallest)}]
  if {[llength $inputs] > 0} {
    set_input_delay -min [expr {0.05 * $period + $latency}] -clock i_clk $inputs
  }
  puts $out [format "retimed_latency %.1f" $latency]
  foreach corner $::env(CORNERS) {
    puts $out [format "retimed_corner %s hold %.1f" $corner [sta::worst_slack -corner $corner -min]]
  }

  if {[llength $inputs] > 0} {
    set_input_delay -min [expr {0.05 * $period + $io_latency}] -clock i_clk $inputs
  }
  foreach corner $::env(CORNERS) {
    set hold [sta::worst_slack -corner $corner -min]
    if {abs($hold - [dict get $hold_given $corner]) > 0.01} {
      close $out
      error "pnr_figures: hold at $corner is $hold after the input delays were put back"
    }
  }
}
close $out
puts "Layout figures written to $path"
