rtl/common/cm_fifo_chk.sv
rtl/common/cm_ram_1p_chk.sv
rtl/common/cm_ram_1r1w_chk.sv
rtl/control/cm_control_chk.sv
rtl/control/cm_report_axi_chk.sv
rtl/covariance/cm_cov_store_chk.sv
rtl/egress/cm_playout_buffer_chk.sv
rtl/egress/cm_egress_chk.sv
rtl/egress/cm_dl_egress_chk.sv
rtl/eigvec/cm_eigvec_chk.sv
rtl/ingress/cm_ingress_buffer_chk.sv
rtl/ingress/cm_ingress_chk.sv
rtl/ingress/cm_dl_ingress_chk.sv
rtl/jacobi/cm_jacobi_array_chk.sv
rtl/jacobi/cm_jacobi_diag_chk.sv
rtl/mac/cm_mac_array_chk.sv
rtl/normalizer/cm_normalizer_chk.sv
rtl/track/cm_track_chk.sv
rtl/selector/cm_subspace_sel_chk.sv
rtl/sequencer/cm_job_seq_model.sv
rtl/sequencer/cm_job_seq_chk.sv
dv/formal/cm_vvalid_sva.sv
rtl/timing/cm_timing_chk.sv
rtl/weights/cm_weight_store_chk.sv
rtl/top/cm_top_chk.sv
