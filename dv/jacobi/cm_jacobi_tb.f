+incdir+dv/model
dv/model/cm_jacobi_model.sv
dv/jacobi/cm_jacobi_if.sv
dv/jacobi/cm_jacobi_tb_pkg.sv
dv/jacobi/cm_jacobi_tb.sv
