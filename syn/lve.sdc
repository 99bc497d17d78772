# CLOCK
create_clock -name clk -period 1876 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# A fifth of the period is kept for the neighbour, and the minimum delays
# stand for its fastest clock-to-output and hold. Some inputs reach macro pins
# through logic alone (m_ds_tready_i), and pready_o comes straight from the
# reset synchronizer, so both bounds are needed on every port. The delays
# refer to the ideal edge of clk, so the hold repair pads each input by about
# the insertion delay of the tree.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 375 $inputs
set_input_delay -clock clk -min 25 $inputs
set_output_delay -clock clk -max 375 [all_outputs]
set_output_delay -clock clk -min -25 [all_outputs]

# RESET
# rst_ni only reaches the reset synchronizer, whose flops clear asynchronously
# and release two edges later, so no path from the pin is timed.
set_false_path -from [get_ports rst_ni]
