// Proof environment for the V valid rule of the job sequencer, checked by the bound cm_vvalid_sva.
module cm_vvalid_formal
  import cm_pkg::*;
#(
    localparam int unsigned TRACE_W = 55,
    localparam int unsigned N_ANT   = 16
) (
    input logic                            clk,
    input logic                            ctl_all_enable,
    input logic                            ctl_all_soft_reset,
    input logic                            cov_seq_occ_valid,
    input logic                            cov_seq_occ_bank,
    input logic          [ ABS_SLOT_W-1:0] cov_seq_occ_abs_slot,
    input cm_epoch_cfg_t                   cov_seq_occ_cfg,
    input logic                            cov_seq_occ_cold,
    input logic                            cov_seq_avg_done,
    input logic                            cov_seq_avg_restart,
    input logic signed   [    TRACE_W-1:0] cov_seq_trace,
    input logic          [SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input logic                            tim_seq_restart,
    input logic                            nrm_seq_done,
    input logic signed   [            6:0] nrm_seq_shift,
    input logic                            nrm_seq_no_energy,
    input logic                            jac_seq_done,
    input logic                            trk_seq_wb_done,
    input logic          [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input logic          [SUBBAND_MAX-1:0] ws_seq_bank,
    input logic                            sel_seq_done,
    input logic                            sel_seq_loss,
    input logic          [      N_ANT-1:0] sel_seq_mask
);

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  // The properties are those of cm_vvalid_sva, which the proof reads with the sequencer and binds into it. The
  // engine is pdr, so a pass holds at every depth and the proof is unbounded.
  logic                 seq_cov_occ_take;
  logic                 seq_cov_avg_start;
  logic [SUBBAND_W-1:0] seq_cov_avg_subband;
  logic                 seq_nrm_start;
  logic                 seq_sel_start;
  logic                 seq_sel_warm;
  logic [  N_ANT-1:0]   seq_trk_mask;
  logic [TRK_COUNT_W-1:0] seq_sel_count;
  logic [TRK_CAPTURE_W-1:0] seq_sel_capture_thr;
  logic                 seq_trk_warm;
  logic [SUBBAND_W-1:0] seq_trk_subband;
  logic                 seq_trk_wb_start;
  logic                 seq_ctl_track_loss;

  cm_job_seq #(
      .N_ANT(N_ANT)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_all_enable      (ctl_all_enable),
      .ctl_all_soft_reset  (ctl_all_soft_reset),
      .cov_seq_occ_valid   (cov_seq_occ_valid),
      .seq_cov_occ_take    (seq_cov_occ_take),
      .cov_seq_occ_bank    (cov_seq_occ_bank),
      .cov_seq_occ_abs_slot(cov_seq_occ_abs_slot),
      .cov_seq_occ_cfg     (cov_seq_occ_cfg),
      .cov_seq_occ_cold    (cov_seq_occ_cold),
      .seq_cov_avg_start   (seq_cov_avg_start),
      .seq_cov_avg_bank    (),
      .seq_cov_avg_subband (seq_cov_avg_subband),
      .seq_cov_avg_k       (),
      .seq_cov_avg_release (),
      .cov_seq_avg_done    (cov_seq_avg_done),
      .cov_seq_avg_restart (cov_seq_avg_restart),
      .cov_seq_trace       (cov_seq_trace),
      .cov_seq_avg_clear   (cov_seq_avg_clear),
      .tim_seq_restart     (tim_seq_restart),
      .seq_nrm_start       (seq_nrm_start),
      .seq_nrm_subband     (),
      .seq_nrm_trace       (),
      .seq_nrm_sweeps      (),
      .nrm_seq_done        (nrm_seq_done),
      .nrm_seq_shift       (nrm_seq_shift),
      .nrm_seq_no_energy   (nrm_seq_no_energy),
      .jac_seq_done        (jac_seq_done),
      .seq_trk_warm        (seq_trk_warm),
      .seq_trk_subband     (seq_trk_subband),
      .seq_trk_sweeps      (),
      .seq_trk_wb_start    (seq_trk_wb_start),
      .trk_seq_wb_done     (trk_seq_wb_done),
      .seq_trk_mask        (seq_trk_mask),
      .seq_ws_job_valid    (),
      .seq_ws_job_abs_slot (),
      .seq_ws_job_d_delay  (),
      .ws_seq_bank_free    (ws_seq_bank_free),
      .ws_seq_bank         (ws_seq_bank),
      .seq_ws_set_valid    (),
      .seq_ws_set_abs_slot (),
      .seq_ws_set_d_delay  (),
      .seq_ws_set_mask     (),
      .seq_ws_set_keep     (),
      .seq_sel_start       (seq_sel_start),
      .seq_sel_subband     (),
      .seq_sel_bank        (),
      .seq_sel_n_beam      (),
      .seq_sel_write       (),
      .seq_sel_abs_slot    (),
      .seq_sel_shift       (),
      .seq_sel_sweeps      (),
      .seq_sel_no_energy   (),
      .seq_sel_restart     (),
      .seq_sel_warm        (seq_sel_warm),
      .seq_sel_count       (seq_sel_count),
      .seq_sel_capture_thr (seq_sel_capture_thr),
      .sel_seq_done        (sel_seq_done),
      .sel_seq_loss        (sel_seq_loss),
      .sel_seq_mask        (sel_seq_mask),
      .seq_ctl_track_loss  (seq_ctl_track_loss),
      .seq_ctl_quiet       ()
  );

  // ENVIRONMENT
  // The control refuses a REFRESH outside 1 to 256, and an offered occasion keeps its settings and its skip
  // mark until the cycle it is taken in.
  logic                     track_en_offered;
  logic [TRK_REFRESH_W-1:0] refresh_offered;
  logic                     cold_offered;
  logic [              4:0] n_beam_offered;
  logic [TRK_CAPTURE_W-1:0] capture_thr_offered;

  always_ff @(posedge clk) begin
    track_en_offered    <= cov_seq_occ_cfg.track_en;
    refresh_offered     <= cov_seq_occ_cfg.refresh;
    cold_offered        <= cov_seq_occ_cold;
    n_beam_offered      <= cov_seq_occ_cfg.n_beam;
    capture_thr_offered <= cov_seq_occ_cfg.capture_thr;
  end

  always_comb begin
    if (!init) begin
      assume (cov_seq_occ_cfg.refresh >= TRK_REFRESH_W'(1) && cov_seq_occ_cfg.refresh <= TRK_REFRESH_W'(256));
      if (seq_cov_occ_take) begin
        assume (cov_seq_occ_cfg.track_en == track_en_offered && cov_seq_occ_cfg.refresh == refresh_offered &&
                cov_seq_occ_cold == cold_offered && cov_seq_occ_cfg.n_beam == n_beam_offered &&
                cov_seq_occ_cfg.capture_thr == capture_thr_offered);
      end
    end
  end

endmodule
