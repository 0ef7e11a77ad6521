# 600 MHz, the clock of every unit
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Unit ports meet registers of the neighbouring unit on the same clock tree, so their delays
# count from the clock's arrival at a register of this unit. They keep the budget of the block ports.
set clock_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 550 -clock clk -reference_pin $clock_reference $in_ports
set_input_delay -min 50 -clock clk -reference_pin $clock_reference $in_ports
set_output_delay -max 550 -clock clk -reference_pin $clock_reference [all_outputs]
set_output_delay -min 50 -clock clk -reference_pin $clock_reference [all_outputs]

# The reset net is unbuffered until placement, so only data pins are timed before it.
# reset_timing.tcl lifts this exception ahead of the clock tree.
set_false_path -from [get_ports rst_n]
