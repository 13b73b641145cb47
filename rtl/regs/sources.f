rtl/regs/svl_regs.sv
