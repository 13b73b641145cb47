rtl/cpr/svl_cpr_pkg.sv
rtl/cpr/svl_cpr_prefix.sv
rtl/cpr/svl_cpr_vv.sv
rtl/cpr/svl_cpr_csa.sv
rtl/cpr/svl_cpr_loop.sv
rtl/cpr/svl_cpr_aid.sv
rtl/cpr/svl_cpr_dpll.sv
rtl/cpr/svl_cpr_rotate.sv
rtl/cpr/svl_cpr.sv
