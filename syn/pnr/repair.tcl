# Sourced before the flow's CTS and global routing steps, whose timing
# repair runs on the built clock tree.
if { [info procs rz_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper rz_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    rz_reference_ports
    if { [info exists ::env(PNR_REPAIR_ITERATIONS)] && $::env(PNR_REPAIR_ITERATIONS) ne "" } {
      lappend args -max_iterations $::env(PNR_REPAIR_ITERATIONS)
    }
    rz_flow_repair_timing_helper {*}$args
  }
}

# The port delays are taken from the sink of clk (a flop or a RAM) that the
# tree reaches first, over the corners, so that an input's hold and an
# output's setup are checked against the earliest clock edge of the part.
# The budget is sourced at the top level, where the flow reads the SDC.
proc rz_reference_ports { } {
  if { [llength [get_ports -quiet clk_i]] == 0 } {
    return
  }
  set_propagated_clock [get_clocks clk]
  sta::with_output_to_variable ::rz_latency_report { report_clock_latency -clocks clk }
  uplevel #0 [list source $::env(PNR_BUDGET)]
  uplevel #0 [list source $::env(PNR_PORTS)]

  # A part with no flop or RAM (the L1's sequencer) has no tree, so its
  # ports are timed from the clock port, which is then exact.
  if { ![regexp -line {^\s*[-0-9.]+\s+network latency (\S+)$} $::rz_latency_report -> pin] } {
    if { [llength [all_registers]] != 0 } {
      error "no clock sink of clk in:\n$::rz_latency_report"
    }
    puts "Port delays from the clock port, because the part has no clock sink"
    rz_port_delays ""
    return
  }
  puts "Port delays from the clock at $pin"
  rz_port_delays [get_pins $pin]
}
