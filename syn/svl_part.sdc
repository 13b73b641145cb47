# Constraints of a sub-module that is synthesized alone for the bottom-up build.
# The port delays stand for a clock-to-output time instead of a share of the
# period, so they hold only where the unit drives each input from a register
# or a macro output and takes each output into one. make boundary-check checks
# that for the tag inputs of the carrier recovery sub-modules alone.
# 250 ps covers the register file macros' 218 ps read time.
set clock_period 3125

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk -max 250 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 250 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# RESET
set_false_path -from [get_ports -quiet rst_ni]
set_false_path -to [all_registers -async_pins]
