-f rtl/svl.f
formal/svl_ebuf_check.sv
formal/svl_regs_check.sv
formal/svl_pilot_lock_check.sv
