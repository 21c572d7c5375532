# The reset is buffered by the placement steps, so from clock tree synthesis on it is timed
# with the budget of the other inputs.
set clock_period [get_property [get_clocks clk] period]
set_input_delay -clock clk -max [expr {0.25 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
