# ogc_rmd standalone constraints

# Define the block clock
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budget the unit ports like the block ports
# The sequencer, the DMA client ports and the job table launch from and
# capture into registers, with their muxes and wires in the third of the
# period that the block leaves to a peer.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 1000 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# Budget the reset port
set_input_delay -clock clk -max 1000 [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]

# Leave the reset tree to layout
set_false_path -from [get_ports rst_n]
