// Job sequencer behind a soft-reset register that resets low, as the control unit drives it.
module cm_job_seq_env
  import cm_pkg::*;
#(
    localparam int unsigned TRACE_W = 55
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_enable,
    input logic soft_reset_request,

    // covariance store
    input  logic                            cov_seq_occ_valid,
    output logic                            seq_cov_occ_take,
    input  logic                            cov_seq_occ_bank,
    input  logic          [ ABS_SLOT_W-1:0] cov_seq_occ_abs_slot,
    input  cm_epoch_cfg_t                   cov_seq_occ_cfg,
    input  logic                            cov_seq_occ_cold,
    output logic                            seq_cov_avg_start,
    output logic                            seq_cov_avg_bank,
    output logic          [  SUBBAND_W-1:0] seq_cov_avg_subband,
    output logic          [            3:0] seq_cov_avg_k,
    output logic                            seq_cov_avg_release,
    input  logic                            cov_seq_avg_done,
    input  logic                            cov_seq_avg_restart,
    input  logic signed   [    TRACE_W-1:0] cov_seq_trace,
    input  logic          [SUBBAND_MAX-1:0] cov_seq_avg_clear,

    // timing
    input logic tim_seq_restart,

    // normalizer
    output logic                        seq_nrm_start,
    output logic        [SUBBAND_W-1:0] seq_nrm_subband,
    output logic signed [  TRACE_W-1:0] seq_nrm_trace,
    output logic        [          3:0] seq_nrm_sweeps,
    input  logic                        nrm_seq_done,
    input  logic signed [          6:0] nrm_seq_shift,
    input  logic                        nrm_seq_no_energy,

    // Jacobi array
    input logic jac_seq_done,

    // tracking transform
    output logic                 seq_trk_warm,
    output logic [SUBBAND_W-1:0] seq_trk_subband,
    output logic [          1:0] seq_trk_sweeps,
    output logic                 seq_trk_wb_start,
    input  logic                 trk_seq_wb_done,
    output logic [         63:0] seq_trk_mask,

    // weight store
    output logic                   seq_ws_job_valid,
    output logic [ ABS_SLOT_W-1:0] seq_ws_job_abs_slot,
    output logic [            2:0] seq_ws_job_d_delay,
    input  logic [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input  logic [SUBBAND_MAX-1:0] ws_seq_bank,
    output logic                   seq_ws_set_valid,
    output logic [ ABS_SLOT_W-1:0] seq_ws_set_abs_slot,
    output logic [            2:0] seq_ws_set_d_delay,
    output logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    output logic [SUBBAND_MAX-1:0] seq_ws_set_keep,

    // selector
    output logic                         seq_sel_start,
    output logic        [ SUBBAND_W-1:0] seq_sel_subband,
    output logic                         seq_sel_bank,
    output logic        [           4:0] seq_sel_n_beam,
    output logic                         seq_sel_write,
    output logic        [ABS_SLOT_W-1:0] seq_sel_abs_slot,
    output logic signed [           6:0] seq_sel_shift,
    output logic        [           3:0] seq_sel_sweeps,
    output logic                         seq_sel_no_energy,
    output logic                         seq_sel_restart,
    output logic                            seq_sel_warm,
    output logic        [  TRK_COUNT_W-1:0] seq_sel_count,
    output logic        [TRK_CAPTURE_W-1:0] seq_sel_capture_thr,
    input  logic                            sel_seq_done,
    input  logic                            sel_seq_loss,
    input  logic        [             63:0] sel_seq_mask,

    // control
    output logic seq_ctl_track_loss,
    output logic seq_ctl_quiet
);

  logic ctl_all_soft_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_all_soft_reset <= 1'b0;
    else ctl_all_soft_reset <= soft_reset_request;
  end

  cm_job_seq u_job_seq (.*);

endmodule
