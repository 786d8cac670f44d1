-f rtl/cm_macros_sim.f
-f rtl/cm_top.f
-f rtl/cm_chk.f
-f dv/top/cm_tb.f
