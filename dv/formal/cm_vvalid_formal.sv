// Proof harness for the V valid rule of the job sequencer against a model built from its ports.
module cm_vvalid_formal
  import cm_pkg::*;
#(
    localparam int unsigned TRACE_W = 55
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
    input logic                            jac_seq_loss,
    input logic                            trk_seq_wb_done,
    input logic          [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input logic          [SUBBAND_MAX-1:0] ws_seq_bank,
    input logic                            sel_seq_done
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
  logic                 seq_sel_loss;
  logic                 seq_trk_warm;
  logic [SUBBAND_W-1:0] seq_trk_subband;
  logic                 seq_trk_wb_start;
  logic                 seq_ctl_track_loss;

  cm_job_seq u_seq (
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
      .jac_seq_loss        (jac_seq_loss),
      .seq_jac_threshold   (),
      .seq_trk_warm        (seq_trk_warm),
      .seq_trk_subband     (seq_trk_subband),
      .seq_trk_sweeps      (),
      .seq_trk_wb_start    (seq_trk_wb_start),
      .trk_seq_wb_done     (trk_seq_wb_done),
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
      .seq_sel_loss        (seq_sel_loss),
      .sel_seq_done        (sel_seq_done),
      .seq_ctl_track_loss  (seq_ctl_track_loss),
      .seq_ctl_quiet       ()
  );

  // ENVIRONMENT
  // The control refuses a REFRESH outside 1 to 256, and an offered occasion keeps its settings and its skip
  // mark until the cycle it is taken in.
  logic                     track_en_offered;
  logic [TRK_REFRESH_W-1:0] refresh_offered;
  logic                     cold_offered;

  always_ff @(posedge clk) begin
    track_en_offered <= cov_seq_occ_cfg.track_en;
    refresh_offered  <= cov_seq_occ_cfg.refresh;
    cold_offered     <= cov_seq_occ_cold;
  end

  always_comb begin
    if (!init) begin
      assume (cov_seq_occ_cfg.refresh >= TRK_REFRESH_W'(1) && cov_seq_occ_cfg.refresh <= TRK_REFRESH_W'(256));
      if (seq_cov_occ_take) begin
        assume (cov_seq_occ_cfg.track_en == track_en_offered && cov_seq_occ_cfg.refresh == refresh_offered &&
                cov_seq_occ_cold == cold_offered);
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

  cm_job_seq_model u_model (.*);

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
      if (seq_sel_start) begin
        a_loss_flag : assert (seq_sel_loss == job_loss);
      end
      if (seq_sel_loss) begin
        a_loss_only_warm : assert (seq_sel_warm);
      end
    end
  end

endmodule
