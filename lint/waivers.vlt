`verilator_config

// Concurrent assertions read the reset in their disable clause, which Verilator
// counts as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET

// APB4 protection attributes carry no meaning for this block (doc/registers.rst).
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/svl_regs.sv" -match "*pprot_i*"

// The delay line without reset keeps the reset port so both variants share one
// port list.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/svl_pipe.sv" -match "*rst_ni*"

// Adder trees that carry no valid or tag leave that pipeline's outputs open,
// and synthesis removes it.
lint_off -rule PINMISSING -file "*" -match "*missing pin: 'sum_valid_o'*"
lint_off -rule PINMISSING -file "*" -match "*missing pin: 'sum_tag_o'*"

// A delay line of depth zero is a wire and keeps the clock port, so both
// variants share one port list.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/svl_pipe.sv" -match "*clk_i*"

// An open transform section has no register and keeps its clock and enable
// ports, so both variants share one port list.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/svl_fft_section.sv" -match "*clk_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/svl_fft_section.sv" -match "*en_i*"

// The write mask of a RAM wider than 8192 bits is one replication of its width.
lint_off -rule WIDTHCONCAT -file "*rtl/common/svl_ram_1r1w.sv" -match "*Replication*"

// A build holds one of the two equalizers, so the constants of the other go unused.
lint_off -rule UNUSEDPARAM -file "*rtl/svl_pkg.sv" -match "*'FD_*"
lint_off -rule UNUSEDPARAM -file "*rtl/fdeq/svl_fdeq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/eq/svl_eq_pkg.sv"
