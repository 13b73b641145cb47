# The ASAP7 libraries count time in picoseconds, so 3125 is the 320 MHz clock.
set clock_period 3125

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk -max 625 $data_inputs
set_input_delay -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# RESET
# Only data pins are timed before placement, because the reset network is not
# buffered until then. Recovery on the reset pins must be timed in layout once
# the reset tree is built.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
