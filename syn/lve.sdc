# CLOCK
create_clock -name clk -period 1876 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# The neighbours run on the same clock tree as the engine, so the ports are
# timed against a virtual copy of clk that the layout gives the latency of
# the tree. Against clk itself every input would need the whole insertion
# delay of padding for hold. A fifth of the period is kept for the
# neighbour, and the minimum delays stand for its fastest clock-to-output
# and hold. Some inputs reach macro pins and some outputs come from
# registers without logic, so both bounds are needed on every port.
create_clock -name clk_ports -period 1876
set_clock_uncertainty 50 [get_clocks clk_ports]
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max 375 $inputs
set_input_delay -clock clk_ports -min 25 $inputs
set_output_delay -clock clk_ports -max 375 [all_outputs]
set_output_delay -clock clk_ports -min -25 [all_outputs]

# RESET
# rst_ni only reaches the reset synchronizer, whose flops clear asynchronously
# and release two edges later, so no path from the pin is timed.
set_false_path -from [get_ports rst_ni]
