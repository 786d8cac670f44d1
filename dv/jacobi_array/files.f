rtl/common/cm_pkg.sv
rtl/common/cm_add_select.sv
rtl/common/cm_cordic_stage.sv
rtl/jacobi/cm_jacobi_diag.sv
rtl/jacobi/cm_jacobi_rot_mul.sv
rtl/jacobi/cm_jacobi_rot.sv
rtl/jacobi/cm_jacobi_rot_block.sv
rtl/jacobi/cm_jacobi_proc.sv
rtl/jacobi/cm_jacobi_proc_pair.sv
rtl/jacobi/cm_jacobi_array.sv
rtl/eigvec/cm_eigvec_proc.sv
rtl/eigvec/cm_eigvec_array.sv
rtl/jacobi/cm_jacobi_array_chk.sv
rtl/eigvec/cm_eigvec_chk.sv
dv/jacobi_array/tb_jacobi_array.sv
