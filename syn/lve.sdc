# CLOCK
create_clock -name clk -period 1876 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Every port is registered on both sides of the boundary. A fifth of the period
# is kept for the neighbour, and the minimum delays stand for its fastest
# clock-to-output and hold.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 375 $data_inputs
set_input_delay -clock clk -min 25 $data_inputs
set_output_delay -clock clk -max 375 [all_outputs]
set_output_delay -clock clk -min -25 [all_outputs]

# RESET
# rst_ni only reaches the reset synchronizer, whose flops clear asynchronously
# and release two edges later, so no path from the pin is timed.
set_false_path -from [get_ports rst_ni]
