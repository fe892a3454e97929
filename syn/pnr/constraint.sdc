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

# Units of the top level take the budget that synthesis uses. The bank's
# parts have no entry there, so a neighbour takes 30 percent of the cycle on
# either side of each port, an input changes no sooner than 100 ps after the
# edge and an output must hold 50 ps past it.
source $::env(PNR_BUDGET)
if { [dict exists $rz_budget_ports $::env(PNR_BUDGET_UNIT)] } {
  rz_budget_apply $::env(PNR_BUDGET_UNIT) clk
} else {
  set data_inputs [delete_from_list [all_inputs] $clock_ports]
  set_input_delay -max [expr {0.3 * $period}] -clock clk $data_inputs
  set_input_delay -min 100 -clock clk $data_inputs
  set_output_delay -max [expr {0.3 * $period}] -clock clk [all_outputs]
  set_output_delay -min -50 -clock clk [all_outputs]
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 2 [all_outputs]
