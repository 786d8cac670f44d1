+incdir+dv/model
dv/model/cm_jacobi_model.sv
dv/jacobi/cm_jacobi_study.sv
