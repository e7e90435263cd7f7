# Clock tree latency on the inputs, then the timing repair that the flow's
# clock tree step would run (make pnr sets SKIP_CTS_REPAIR_TIMING)

# A block's inputs from outside its unit come from flops on the same clock tree
# as its own, so such an input changes a tree latency after the ideal edge at
# the earliest. The seams to other blocks count from the clock at the block's
# earliest register instead (see pnr_latency.tcl). Port
# delays count from the ideal edge, and without the latency the hold repair
# would buffer every input bit for all of it. We take three quarters of the
# smallest latency at the block's flops over both corners, because routing
# still changes it. syn/pnr_report.py checks it against the routed tree.
source [file join [file dirname [info script]] pnr_latency.tcl]
set smallest [rl_smallest_clock_latency]
if {$smallest eq ""} {
  error "pnr_cts: no clock latency in the report"
}
set io_latency [expr {floor(0.75 * $smallest)}]
set period [get_property [get_clocks i_clk] period]
set in_min [expr {0.05 * $period + $io_latency}]
set unit_inputs [rl_unit_inputs]
if {[llength $unit_inputs] > 0} {
  set_input_delay -min $in_min -clock i_clk $unit_inputs
}

set reference [rl_earliest_clock_pin]
rl_seam_delays $reference
puts "Seams count from the clock at [expr {$reference eq {} ? {the ideal edge} : $reference}]"

set out [open $::env(REPORTS_DIR)/4_rl_io_latency.rpt w]
puts $out [format "io_latency %.1f" $io_latency]
close $out
puts [format "%d unit inputs change %.1f ps after the edge at the earliest (tree latency %.1f ps)" \
  [llength $unit_inputs] $in_min $smallest]

# A block of a few cells in front of its macros (rl_l1_data) can need more
# hold buffers than the repair's default share of its instance count
set repair_args {}
if {[info exists ::env(RL_MAX_BUFFER_PERCENT)]} {
  lappend repair_args -max_buffer_percent $::env(RL_MAX_BUFFER_PERCENT)
}
repair_timing_helper {*}$repair_args

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
