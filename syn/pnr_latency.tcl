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
