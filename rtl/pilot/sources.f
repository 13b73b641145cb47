rtl/pilot/svl_pilot_search.sv
rtl/pilot/svl_pilot_lock.sv
rtl/pilot/svl_pilot.sv
