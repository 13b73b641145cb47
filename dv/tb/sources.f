-f rtl/svl.f
dv/tb/svl_timing_tb.sv
dv/tb/svl_fdeq_filt_tb.sv
