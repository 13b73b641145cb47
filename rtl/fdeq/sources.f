rtl/fdeq/svl_fdeq_pkg.sv
rtl/fdeq/svl_fdeq_bank.sv
rtl/fdeq/svl_fdeq_filt.sv
rtl/fdeq/svl_fdeq_centroid.sv
rtl/fdeq/svl_fdeq_taps.sv
rtl/fdeq/svl_fdeq_stat.sv
rtl/fdeq/svl_fdeq_engine.sv
rtl/fdeq/svl_fdeq.sv
