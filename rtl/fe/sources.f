rtl/fe/svl_fe_sum.sv
rtl/fe/svl_fe_dc.sv
rtl/fe/svl_fe_agc.sv
rtl/fe/svl_fe.sv
