# CLOCK
# The uncertainty stands for jitter and margin at setup. Jitter does not move
# the two ends of a hold check apart, so hold keeps a small margin only.
create_clock -name clk -period 1876 [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT DELAYS
# A fifth of the period is kept for the neighbour, and the minimum delays
# stand for its fastest clock-to-output and hold. Some inputs reach macro pins
# through logic alone (m_ds_tready_i), and pready_o comes straight from the
# reset synchronizer, so both bounds are needed on every port.
#
# The neighbour's registers hang on the same clock tree as ours, so the
# delays count from the clock at one of our own registers, the first flop of
# the reset synchronizer, which every layout top holds. Against the ideal
# edge, every input missed hold by the whole insertion delay of the tree and
# was padded with hold buffers for it. Before the tree, and where the netlist
# has no such flop, the delays count from the ideal edge.
set inputs [all_inputs -no_clocks]
set reference [lindex [get_pins -of_objects [get_cells -of_objects [get_nets rst_ni]] \
  -filter "is_register_clock"] 0]
if { [llength $reference] } {
  set_input_delay -clock clk -max 375 -reference_pin $reference $inputs
  set_input_delay -clock clk -min 25 -reference_pin $reference $inputs
  set_output_delay -clock clk -max 375 -reference_pin $reference [all_outputs]
  set_output_delay -clock clk -min -25 -reference_pin $reference [all_outputs]
} else {
  set_input_delay -clock clk -max 375 $inputs
  set_input_delay -clock clk -min 25 $inputs
  set_output_delay -clock clk -max 375 [all_outputs]
  set_output_delay -clock clk -min -25 [all_outputs]
}

# RESET
# rst_ni only reaches the reset synchronizer, whose flops clear asynchronously
# and release two edges later, so no path from the pin is timed.
set_false_path -from [get_ports rst_ni]
