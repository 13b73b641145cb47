# The ASAP7 libraries count time in picoseconds, so 3125 is the 320 MHz clock.
set clock_period 3125

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
# The reset is timed like any other input here, because every unit takes
# rst_ni from a synchronizer flop of its own in the top, and the tree is built
# by now.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk -max 625 $data_inputs
set_input_delay -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# UNIT BOUNDARIES
# These ports carry a path that passes through logic on both sides of a unit
# boundary, so each pair splits the period between driver and receiver and
# the two unit runs together time the whole path. The read words and the bank
# in use leave registers and are due at 625 ps, as the receiver's input delay
# assumes. The read address, the coefficient write strobe and the merged
# write words pass the register block and are due at 1000 ps. Of these names,
# rdata_o, bank_use_o, addr_i, we_i and wdata_i are those of the coefficient
# banks laid out alone.
set_output_delay -clock clk -max 2500 \
  [get_ports -quiet {coef_rdata_o* rdata_o* bank_use_o tap_rdata_o*}]
set_input_delay -clock clk -max 625 [get_ports -quiet {coef_rdata_i* cd_bank_use_i tap_rdata_i*}]
set_output_delay -clock clk -max 2125 \
  [get_ports -quiet {coef_addr_o* coef_we_o coef_wdata_o* tap_addr_o* tap_wdata_o*}]
set_input_delay -clock clk -max 1000 \
  [get_ports -quiet {coef_addr_i* coef_we_i coef_wdata_i* tap_addr_i* tap_wdata_i* addr_i* we_i wdata_i*}]

# Interrupt sources pass the edge detectors of the monitor on their way from
# the units' status to the register block, due at 1000 ps.
set_output_delay -clock clk -max 2125 [get_ports -quiet irq_src_o*]
set_input_delay -clock clk -max 1000 [get_ports -quiet irq_src_i*]
