rtl/fdeq/svl_fdeq_bank.sv
rtl/fdeq/svl_fdeq_filt.sv
