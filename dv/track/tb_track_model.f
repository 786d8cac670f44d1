+incdir+dv/model
dv/model/cm_jacobi_model.sv
dv/track/tb_track_model.sv
