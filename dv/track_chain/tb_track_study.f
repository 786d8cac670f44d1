+incdir+dv/model
dv/model/cm_jacobi_model.sv
dv/track_chain/cm_track_chain_pkg.sv
dv/track_chain/tb_track_study.sv
