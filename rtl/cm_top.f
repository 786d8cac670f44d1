rtl/common/cm_pkg.sv
rtl/common/cm_add_select.sv
rtl/common/cm_cordic_stage.sv
rtl/common/cm_fifo.sv
rtl/common/cm_ram_1p.sv
rtl/common/cm_ram_1r1w.sv
rtl/common/cm_reset_sync.sv
rtl/timing/cm_timing.sv
rtl/timing/cm_timing_line.sv
rtl/control/cm_control.sv
rtl/control/cm_report_axi.sv
rtl/ingress/cm_ingress.sv
rtl/ingress/cm_ingress_alarm.sv
rtl/ingress/cm_ingress_buffer.sv
rtl/ingress/cm_ingress_check.sv
rtl/ingress/cm_dl_ingress.sv
rtl/mac/cm_cov_map_table.sv
rtl/mac/cm_mac_array.sv
rtl/mac/cm_mac_cell.sv
rtl/mac/cm_mac_drain.sv
rtl/mac/cm_mac_row.sv
rtl/mac/cm_mac_col.sv
rtl/mac/cm_mac_sched.sv
rtl/weights/cm_weight_store.sv
rtl/egress/cm_playout_buffer.sv
rtl/egress/cm_egress.sv
rtl/egress/cm_dl_egress.sv
rtl/covariance/cm_cov_store.sv
rtl/covariance/cm_cov_store_avg.sv
rtl/sequencer/cm_job_seq.sv
rtl/normalizer/cm_normalizer.sv
rtl/track/cm_track_mul.sv
rtl/track/cm_track_mac.sv
rtl/track/cm_track_energy.sv
rtl/track/cm_track_group.sv
rtl/track/cm_track.sv
rtl/jacobi/cm_jacobi_array.sv
rtl/jacobi/cm_jacobi_diag.sv
rtl/jacobi/cm_jacobi_proc.sv
rtl/jacobi/cm_jacobi_proc_pair.sv
rtl/jacobi/cm_jacobi_rot.sv
rtl/jacobi/cm_jacobi_rot_block.sv
rtl/jacobi/cm_jacobi_rot_mul.sv
rtl/eigvec/cm_eigvec_array.sv
rtl/eigvec/cm_eigvec_proc.sv
rtl/selector/cm_bitonic_sort.sv
rtl/selector/cm_subspace_sel.sv
rtl/top/cm_top.sv
