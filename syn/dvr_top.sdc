# Times in picoseconds, the unit of the ASAP7 standard-cell libraries.
set clock_period 2604

# Port budgets of the interface specification. Requesters launch valid and payload
# from flops and take ready into their own next-state logic, so inputs settle within
# a quarter of the period and outputs are needed 35% of the period before the edge.
set input_max [expr {0.25 * $clock_period}]
set input_min 50
set output_max [expr {0.35 * $clock_period}]

# An output minimum delay is the negative of the hold that the receiver needs, so the
# 50 ps that outputs are held after the edge is -50. The inputs' +50 is the earliest
# change that a requester's flops make after the edge.
set output_min -50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# The reset is unbuffered before placement, so only data pins are timed.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
