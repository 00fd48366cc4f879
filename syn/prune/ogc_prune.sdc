# ogc_prune standalone constraints

create_clock -name clk -period 3125 [get_ports clk]

# Control inputs come from registers in the decoder core
set_input_delay 625 -clock clk [get_ports rst_n]
set_input_delay 625 -clock clk [get_ports init]
set_input_delay 625 -clock clk [get_ports log2l]
set_input_delay 625 -clock clk [get_ports leaf_valid]
set_input_delay 625 -clock clk [get_ports leaf_kind]
set_input_delay 625 -clock clk [get_ports leaf_pcbit]
set_input_delay 625 -clock clk [get_ports node_valid]
set_input_delay 625 -clock clk [get_ports node_rep]

# Node penalties come from the registered sums of ogc_dec_node
set_input_delay 625 -clock clk [get_ports node_p0*]
set_input_delay 625 -clock clk [get_ports node_p1*]

# Leaf LLRs leave time for the f or g unit ahead of them
set_input_delay 1000 -clock clk [get_ports leaf_llr*]

# Registered outputs
set_output_delay 625 -clock clk [get_ports pm*]
set_output_delay 625 -clock clk [get_ports live*]

# Slot assignment feeds the copy selects in the same cycle
set_output_delay 1000 -clock clk [get_ports info_done]
set_output_delay 1000 -clock clk [get_ports info_parent*]
set_output_delay 1000 -clock clk [get_ports info_bit*]
set_output_delay 1000 -clock clk [get_ports info_live*]
