-f rtl/cm_macros_sim.f
-f rtl/cm_top.f
-f rtl/cm_chk.f
+incdir+dv/model
+incdir+dv/top
+incdir+dv/top_sound
+incdir+dv/top_trx
dv/model/cm_model_pkg.sv
dv/model/cm_jacobi_model.sv
dv/model/cm_sound_pkg.sv
dv/top/cm_tb_pkg.sv
dv/top/cm_tb_test_pkg.sv
dv/top_sound/cm_sound_test_pkg.sv
dv/top/cm_sys_if.sv
dv/top/cm_ul_if.sv
dv/top/cm_beam_if.sv
dv/top/cm_apb_if.sv
dv/top/cm_axi_wr_if.sv
dv/top_trx/cm_dl_in_if.sv
dv/top_trx/cm_dl_out_if.sv
dv/top_trx/tb_sound_trx.sv
