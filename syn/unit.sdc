# Clock of every unit
create_clock -name clk -period 2500 [get_ports clk_i]

# The clock is ideal until a tree is built, so we keep 60 ps for the skew of
# that tree and 40 ps for jitter at setup. Hold sees the skew alone, because
# both edges come from the same clock edge.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 60 [get_clocks clk]
