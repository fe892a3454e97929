# Clock and port budget of one unit at 400 MHz (ASAP7 times in ps)
set period 2500
set clock_ports [get_ports -quiet clk_i]

# A unit without a clock gets a virtual one for its port budget
if { [llength $clock_ports] > 0 } {
  create_clock -name clk -period $period $clock_ports
} else {
  create_clock -name clk -period $period
}

# Jitter at setup. The skew is the clock tree's own once it is built.
set_clock_uncertainty -setup 40 [get_clocks clk]

source $::env(PNR_BUDGET)
source $::env(PNR_PORTS)
rz_port_delays ""

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 2 [all_outputs]
