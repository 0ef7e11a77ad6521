# 600 MHz, the clock of every unit
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Unit ports meet registers of the neighbouring unit, so they keep the budget of the block ports
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 550 -clock clk $in_ports
set_input_delay -min 50 -clock clk $in_ports
set_output_delay -max 550 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The reset net is unbuffered until placement, so only data pins are timed before it.
# reset_timing.tcl lifts this exception ahead of the clock tree.
set_false_path -from [get_ports rst_n]
