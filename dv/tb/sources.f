-f rtl/svl.f
dv/tb/svl_timing_tb.sv
