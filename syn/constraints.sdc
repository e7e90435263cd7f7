# Rillet-L2 timing constraints (ASAP7 units are picoseconds)

# Clock
set clk_period 3125
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Port budgets
# Every neighbor (compute unit, AXI fabric, APB bridge) launches and captures
# at a flop on the same clock, so it keeps 30 % of the cycle on its side of a
# port and 40 % is left for a path straight through the block.
set io_max [expr {0.30 * $clk_period}]

# The earliest change at an input is a neighbor's clock-to-Q plus a short
# wire. An output must hold past the edge by the neighbor's hold time plus
# the clock skew between blocks, hence the negative value.
set in_min  [expr {0.05 * $clk_period}]
set out_min [expr {-0.02 * $clk_period}]

# In layout the clock tree step of make pnr moves the earliest change of the
# unit's inputs by the tree latency (see syn/pnr_cts.tcl).

set reset_port  [get_ports -quiet i_rst_n]
set data_inputs [all_inputs -no_clocks]
if {[llength $reset_port] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_port]
}

set_input_delay -max $io_max -clock i_clk $data_inputs
set_input_delay -min $in_min -clock i_clk $data_inputs
set_output_delay -max $io_max -clock i_clk [all_outputs]
set_output_delay -min $out_min -clock i_clk [all_outputs]

# Reset
# The reset net reaches every control register and gets its buffer tree only
# during placement, so its delay before placement means nothing and we leave it
# untimed for synthesis. make pnr sets RL_RESET_TIMED, and from the floorplan on
# the reset is timed like any other input.
set reset_timed [expr {[info exists ::env(RL_RESET_TIMED)] && $::env(RL_RESET_TIMED)}]
if {[llength $reset_port] > 0} {
  if {$reset_timed} {
    set_input_delay -max $io_max -clock i_clk $reset_port
    set_input_delay -min $in_min -clock i_clk $reset_port
  } else {
    set_false_path -from $reset_port
  }
}

# Seams between layout blocks
# make pnr lays out the tile and the bank block by block. At a seam between two
# blocks the cycle is split at the boundary time that make budgets derives from
# the synthesized unit: the driver's output must arrive by then, and the
# receiver's input starts from then. Both sides count these times, and the
# seam's earliest change, from their own flops' clock (see syn/pnr_latency.tcl),
# which is the ideal edge until the clock tree step. An input that another
# block ties to a constant never changes and is not timed. The tables name port
# bits of the RL_LAYOUT sizes.
if {[info exists ::env(RL_SIZE)] && $::env(RL_SIZE) eq "RL_LAYOUT"} {
  source [file join $::env(RL_ROOT) syn pnr_latency.tcl]
  rl_seam_delays ""
  set budget_table [file join $::rl_budget_dir $::env(DESIGN_NAME).tcl]
  if {[file exists $budget_table]} {
    source $budget_table
    foreach name $rl_seam_constants {
      set_false_path -from [get_ports $name]
    }
  }
}
