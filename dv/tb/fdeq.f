-f rtl/svl.f
dv/tb/svl_fdeq_filt_tb.sv
