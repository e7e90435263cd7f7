# Smallest clock latency at the block's flops over every corner, from the
# latency report of OpenSTA, or an empty string when the report has none
proc rl_smallest_clock_latency {} {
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
