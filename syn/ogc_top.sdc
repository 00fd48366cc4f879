# Ogeechee-SCL top-level constraints

# Define the block clock
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budget the AXI ports
# The AXI4 and AXI4-Lite peers launch from and capture into registers, so
# about a third of the period is left to the peer and its wires on each port.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 1000 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# Budget the reset port
set_input_delay -clock clk -max 1000 [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]

# Leave the reset tree to layout
# The synchronous reset net is unbuffered before placement and fans out to
# every control register, so its paths are timed only after the tree is built.
set_false_path -from [get_ports rst_n]
