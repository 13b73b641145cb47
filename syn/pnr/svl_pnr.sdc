# The ASAP7 libraries count time in picoseconds, so 3125 is the 320 MHz clock.
set clock_period 3125

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
# The reset is timed like any other input here, because every unit takes
# rst_ni from the reset synchronizer of the top, and the tree is built by now.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk -max 625 $data_inputs
set_input_delay -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
