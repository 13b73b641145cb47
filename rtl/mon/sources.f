rtl/mon/svl_mon.sv
