// Proof harness for the V valid rule of the job sequencer against a model built from its ports.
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

  // TRACKING MODEL
  logic                                      occ_cold;
  logic [  SUBBAND_W-1:0]                    job_subband;
  logic                                      load_open;
  logic                                      decomp_open;
  logic                                      bank_open;
  logic                                      job_running;
  logic                                      decision;
  logic                                      wb_next;
  logic                                      wb_end;
  logic                                      loss_event;
  logic [SUBBAND_MAX-1:0]                    clear_event;
  logic                                      job_warm;
  logic                                      job_loss;
  logic                                      clear_pending;
  logic [SUBBAND_MAX-1:0]                    model_vvalid;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] model_count;
  logic [SUBBAND_MAX-1:0][        N_ANT-1:0] model_mask;
  logic [SUBBAND_MAX-1:0][  TRK_COUNT_W-1:0] model_mask_count;
  logic [  TRK_CAPTURE_W-1:0]                occ_capture_thr;

  cm_job_seq_model #(
      .N_ANT(N_ANT)
  ) u_model (
      .*
  );

  // PREVIOUS CYCLE
  logic                   decision_d1 = '0;
  logic                   wb_next_d1 = '0;
  logic                   loss_event_d1 = '0;
  logic [SUBBAND_MAX-1:0] clear_event_d1 = '0;
  logic [SUBBAND_MAX-1:0] marked_set_d1 = '0;  // a marked job's write-back that must set its flag

  always_ff @(posedge clk) begin
    decision_d1    <= decision;
    wb_next_d1     <= wb_next;
    loss_event_d1  <= loss_event;
    clear_event_d1 <= clear_event;
    marked_set_d1  <= (wb_end && occ_cold && !job_loss && !clear_pending) ?
        (SUBBAND_MAX'(1) << job_subband) & ~clear_event : '0;
  end

  // PROPERTIES
  // The decision is checked as an equality, so a sequencer that never goes warm fails as well as one that
  // goes warm too often. The sequencer's flags and counts are compared with the model in every cycle. The
  // engine is pdr, so a pass holds at every depth and the proof is unbounded.
  always_comb begin
    if (!init) begin
      a_nrm_start_at_decision : assert (seq_nrm_start == decision_d1);
      a_wb_start : assert (seq_trk_wb_start == wb_next_d1);
      if (seq_sel_start) begin
        a_sel_start_after_jacobi : assert (bank_open);
      end
      if (job_running) begin
        a_subband_held : assert (seq_trk_subband == job_subband);
      end

      a_warm_decision : assert (seq_trk_warm == (job_warm && (load_open || decomp_open)));
      if (seq_sel_start) begin
        a_warm_report : assert (seq_sel_warm == job_warm);
      end
      a_count_model : assert (u_seq.count == model_count);
      if ((load_open || decomp_open || seq_sel_start) && occ_cold) begin
        a_marked_cold : assert (!seq_trk_warm && !seq_sel_warm);
      end
      a_marked_wb_sets : assert ((marked_set_d1 & ~u_seq.vvalid) == '0);

      a_vvalid_model : assert (u_seq.vvalid == model_vvalid);
      a_vvalid_clear : assert ((u_seq.vvalid & clear_event_d1) == '0);

      a_loss_alarm : assert (seq_ctl_track_loss == loss_event_d1);

      if (job_running) begin
        a_trk_mask : assert (seq_trk_mask == model_mask[job_subband]);
      end
      if (seq_sel_start) begin
        a_sel_count : assert (seq_sel_count == model_mask_count[job_subband] &&
                              seq_sel_capture_thr == occ_capture_thr);
      end
    end
  end

endmodule
