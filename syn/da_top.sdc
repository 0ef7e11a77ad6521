# 600 MHz, one clock for the pipeline, both AXI ports and APB
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are registered on both sides: a third of the period outside the block
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 550 -clock clk $in_ports
set_input_delay -min 50 -clock clk $in_ports
set_output_delay -max 550 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The reset is synchronized inside the block; its input is asynchronous
set_false_path -from [get_ports rst_n]
