# Ogeechee-SCL top-level constraints

# Define the block clock
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budget every port but the clock
# The AXI4 and AXI4-Lite peers and the reset synchronizer launch from and
# capture into registers of the same clock, so about a third of the period is
# left to the peer and its wires on each port.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 1000 $inputs
set_input_delay -clock clk -min 50 $inputs
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
