+incdir+rtl/common
rtl/svl_pkg.sv
-f rtl/common/sources.f
-f rtl/regs/sources.f
-f rtl/fe/sources.f
-f rtl/cd/sources.f
-f rtl/timing/sources.f
-f rtl/eq/sources.f
-f rtl/fdeq/sources.f
-f rtl/foe/sources.f
-f rtl/cpr/sources.f
-f rtl/pilot/sources.f
-f rtl/demap/sources.f
-f rtl/mon/sources.f
rtl/svl_top.sv
