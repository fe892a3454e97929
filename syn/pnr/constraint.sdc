# Clock and port budget of one unit at 400 MHz (ASAP7 times in ps)
set period 2500
create_clock -name clk -period $period [get_ports clk_i]

# Port budget: a neighbour takes 30 percent of the cycle on either side of a
# port at the slow corner. At the fast corner an input changes no sooner than
# 100 ps after the edge, and an output must hold 50 ps past it.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {0.3 * $period}] -clock clk $data_inputs
set_input_delay -min 100 -clock clk $data_inputs
set_output_delay -max [expr {0.3 * $period}] -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
