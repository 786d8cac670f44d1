+incdir+dv/model
-f rtl/cm_macros_sim.f
rtl/common/cm_pkg.sv
rtl/common/cm_add_select.sv
rtl/common/cm_cordic_stage.sv
rtl/common/cm_ram_1p.sv
rtl/common/cm_ram_1p_chk.sv
rtl/normalizer/cm_normalizer.sv
rtl/normalizer/cm_normalizer_chk.sv
rtl/track/cm_track_mul.sv
rtl/track/cm_track_mac.sv
rtl/track/cm_track_energy.sv
rtl/track/cm_track_group.sv
rtl/track/cm_track.sv
rtl/track/cm_track_chk.sv
rtl/jacobi/cm_jacobi_diag.sv
rtl/jacobi/cm_jacobi_diag_chk.sv
rtl/jacobi/cm_jacobi_rot_mul.sv
rtl/jacobi/cm_jacobi_rot.sv
rtl/jacobi/cm_jacobi_rot_block.sv
rtl/jacobi/cm_jacobi_proc.sv
rtl/jacobi/cm_jacobi_proc_pair.sv
rtl/jacobi/cm_jacobi_array.sv
rtl/jacobi/cm_jacobi_array_chk.sv
rtl/eigvec/cm_eigvec_proc.sv
rtl/eigvec/cm_eigvec_array.sv
rtl/eigvec/cm_eigvec_chk.sv
rtl/selector/cm_bitonic_sort.sv
rtl/selector/cm_subspace_sel.sv
rtl/selector/cm_subspace_sel_chk.sv
dv/model/cm_jacobi_model.sv
dv/track_chain/cm_track_chain_pkg.sv
dv/track_chain/tb_track_chain.sv
