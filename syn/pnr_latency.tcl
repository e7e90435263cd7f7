# Smallest clock latency at the block's flops over every corner, from the
# latency report of OpenSTA, or an empty string when the report has none.
# A block without registers (rl_l2_pipe_decide) has no tree, and its inputs
# and outputs both meet neighbors' flops, so it counts as zero latency.
proc rl_smallest_clock_latency {} {
  if {[llength [all_registers]] == 0} {
    return 0.0
  }
  sta::with_output_to_variable latency_report {
    report_clock_latency -clock [get_clocks i_clk]
  }
  set smallest ""
  foreach line [split $latency_report "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+latency$} $line -> low]} {
      if {$smallest eq "" || $low < $smallest} {
        set smallest $low
      }
    }
  }
  return $smallest
}

# Folder of the seam budget tables, global because the flow sources this file
# inside a procedure
set ::rl_budget_dir [file join [file dirname [file normalize [info script]]] budgets]

# Data inputs of the block that are inputs of its unit as well. The seams to
# other blocks, listed in the block's budget table, count from the clock at
# the block's earliest register instead (rl_seam_delays), and the inputs tied
# to a constant are not timed (see the SDC).
proc rl_unit_inputs {} {
  set inputs [all_inputs -no_clocks]
  set table [file join $::rl_budget_dir $::env(DESIGN_NAME).tcl]
  if {![file exists $table]} {
    return $inputs
  }
  source $table
  set seams [dict create]
  foreach {name boundary} $rl_seam_inputs {
    dict set seams $name 1
  }
  foreach name $rl_seam_constants {
    dict set seams $name 1
  }
  set unit_inputs {}
  foreach input $inputs {
    if {![dict exists $seams [get_full_name $input]]} {
      lappend unit_inputs $input
    }
  }
  if {[llength $inputs] - [llength $unit_inputs] != [dict size $seams]} {
    error "pnr_latency: the block lacks ports of its budget table $table"
  }
  return $unit_inputs
}

# Clock pin of the block's register with the smallest clock latency over
# every corner, or an empty string for a block without registers
proc rl_earliest_clock_pin {} {
  if {[llength [all_registers]] == 0} {
    return ""
  }
  sta::with_output_to_variable latency_report {
    report_clock_latency -clock [get_clocks i_clk]
  }
  set earliest ""
  set pin ""
  foreach line [split $latency_report "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+network latency (\S+)$} $line -> latency name]} {
      if {$earliest eq "" || $latency < $earliest} {
        set earliest $latency
        set pin $name
      }
    }
  }
  if {$pin eq ""} {
    error "pnr_latency: no register clock pin in the latency report"
  }
  return $pin
}

# Seam budgets of the block, counted from its own clock tree
# The tile or bank that puts the blocks together balances their trees, so a
# seam's boundary time and its earliest change count from the clock at the
# block's earliest register on both sides (-reference_pin, which follows that
# pin's latency at every corner). Before the clock tree, and in a block
# without registers, they count from the ideal edge. The earliest change is
# 1 % of the cycle after the clock, about the clock-to-output delay of the
# fastest flop at BC (32 ps), which every registered output meets and every
# input can rely on.
proc rl_seam_delays {reference} {
  set table [file join $::rl_budget_dir $::env(DESIGN_NAME).tcl]
  if {![file exists $table]} {
    return
  }
  source $table
  set period [get_property [get_clocks i_clk] period]
  set earliest [expr {0.01 * $period}]
  set frame {}
  if {$reference ne ""} {
    set frame [list -reference_pin [get_pins $reference]]
  }
  foreach {name boundary} $rl_seam_inputs {
    set port [get_ports -quiet $name]
    if {[llength $port] != 1} {
      error "pnr_latency: no port $name for its seam budget"
    }
    set_input_delay -max $boundary -clock i_clk {*}$frame $port
    set_input_delay -min $earliest -clock i_clk {*}$frame $port
  }
  foreach {name boundary} $rl_seam_outputs {
    set port [get_ports -quiet $name]
    if {[llength $port] != 1} {
      error "pnr_latency: no port $name for its seam budget"
    }
    set_output_delay -max [expr {$period - $boundary}] -clock i_clk {*}$frame $port
    set_output_delay -min [expr {-$earliest}] -clock i_clk {*}$frame $port
  }
  foreach name $rl_seam_constants {
    if {[llength [get_ports -quiet $name]] != 1} {
      error "pnr_latency: no port $name for its seam budget"
    }
  }
}
