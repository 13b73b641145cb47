rtl/timing/svl_farrow.sv
rtl/timing/svl_interp.sv
rtl/timing/svl_ebuf.sv
rtl/timing/svl_tloop_det.sv
rtl/timing/svl_tloop_ted.sv
rtl/timing/svl_tloop_est.sv
rtl/timing/svl_tloop_lock.sv
rtl/timing/svl_tloop.sv
