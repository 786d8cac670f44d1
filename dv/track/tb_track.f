+incdir+dv/model
-f rtl/cm_macros_sim.f
rtl/common/cm_pkg.sv
rtl/common/cm_ram_1p.sv
rtl/common/cm_ram_1p_chk.sv
rtl/track/cm_track_mul.sv
rtl/track/cm_track_mac.sv
rtl/track/cm_track_energy.sv
rtl/track/cm_track_group.sv
rtl/track/cm_track.sv
rtl/track/cm_track_chk.sv
dv/model/cm_jacobi_model.sv
dv/track/tb_track.sv
