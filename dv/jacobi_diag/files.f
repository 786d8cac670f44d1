rtl/common/cm_pkg.sv
rtl/common/cm_add_select.sv
rtl/common/cm_cordic_stage.sv
rtl/jacobi/cm_jacobi_diag.sv
rtl/jacobi/cm_jacobi_diag_chk.sv
dv/jacobi_diag/tb_jacobi_diag.sv
