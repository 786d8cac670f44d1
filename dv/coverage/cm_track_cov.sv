// Cover points of the sequencer's cold or warm decision, the V valid clear events and the capture test.
module cm_track_cov
  import cm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_all_soft_reset,
    input logic decision,
    input logic track_en,
    input logic occ_cold,
    input logic cov_seq_avg_restart,
    input logic vvalid_now,  // V valid of the job's subband, after this cycle's clears
    input logic [TRK_REFRESH_W-1:0] count_now,
    input logic [TRK_REFRESH_W-1:0] refresh,
    input logic warm_now,
    input logic [SUBBAND_MAX-1:0] vvalid,
    input logic [SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input logic tim_seq_restart,
    input logic state_wback,
    input logic seq_ctl_track_loss,
    input logic sel_seq_done,
    input logic seq_sel_warm,
    input logic sel_seq_loss,
    input logic [4:0] seq_sel_n_beam,
    input logic [TRK_COUNT_W-1:0] seq_sel_count
);

  typedef enum int {
    DECISION_NONE,
    DECISION_WARM,
    DECISION_DISABLED,
    DECISION_MARKED,
    DECISION_AVG_RESTART,
    DECISION_NO_V,
    DECISION_REFRESH
  } decision_e;

  typedef enum int {
    CLEAR_NONE,
    CLEAR_HW_RESET,
    CLEAR_AVG,
    CLEAR_WBACK_SOFT_RESET,
    CLEAR_RESTART,
    CLEAR_LOSS
  } clear_e;

  typedef enum int {
    CAPTURE_NONE,
    CAPTURE_KEPT,
    CAPTURE_LOST
  } capture_e;

  typedef enum int {
    COUNT_NONE,
    COUNT_SAME,
    COUNT_RAISED,
    COUNT_LOWERED
  } count_e;

  decision_e cov_decision;
  clear_e    cov_clear;
  capture_e  cov_capture;
  count_e    cov_count;

  // A value without a bin is not counted, so each sample fills one of the two points
  covergroup cg_track;
    coverpoint cov_decision {
      bins warm = {DECISION_WARM};
      bins cold_disabled = {DECISION_DISABLED};
      bins cold_marked = {DECISION_MARKED};
      bins cold_avg_restart = {DECISION_AVG_RESTART};
      bins cold_no_v = {DECISION_NO_V};
      bins cold_refresh = {DECISION_REFRESH};
    }
    coverpoint cov_clear {
      bins hw_reset = {CLEAR_HW_RESET};
      bins avg_clear = {CLEAR_AVG};
      bins wback_soft_reset = {CLEAR_WBACK_SOFT_RESET};
      bins restart = {CLEAR_RESTART};
      bins loss = {CLEAR_LOSS};
    }
    coverpoint cov_capture {bins kept = {CAPTURE_KEPT}; bins lost = {CAPTURE_LOST};}
    coverpoint cov_count {bins same = {COUNT_SAME}; bins raised = {COUNT_RAISED}; bins lowered = {COUNT_LOWERED};}
  endgroup

  cg_track cg_track_inst = new();

  // DECISION
  // The reasons are taken in this order, so a cold job counts once. The decision itself is checked by
  // the sequencer's assertions, which compare it with the same rule.
  function automatic decision_e decision_reason();
    if (warm_now) return DECISION_WARM;
    if (!track_en) return DECISION_DISABLED;
    if (occ_cold) return DECISION_MARKED;
    if (cov_seq_avg_restart) return DECISION_AVG_RESTART;
    if (!vvalid_now) return DECISION_NO_V;
    if (count_now >= refresh) return DECISION_REFRESH;
    return DECISION_NONE;
  endfunction

  task automatic sample_clear(clear_e kind);
    cov_decision = DECISION_NONE;
    cov_clear    = kind;
    cov_capture  = CAPTURE_NONE;
    cov_count    = COUNT_NONE;
    cg_track_inst.sample();
  endtask

  // CAPTURE TEST
  // A warm job's test at the selector's done, with its beam count against the stored count m. The result
  // itself is checked by the unit and job chain benches.
  task automatic sample_capture();
    cov_decision = DECISION_NONE;
    cov_clear    = CLEAR_NONE;
    cov_capture  = sel_seq_loss ? CAPTURE_LOST : CAPTURE_KEPT;
    if (TRK_COUNT_W'(seq_sel_n_beam) > seq_sel_count) cov_count = COUNT_RAISED;
    else if (TRK_COUNT_W'(seq_sel_n_beam) < seq_sel_count) cov_count = COUNT_LOWERED;
    else cov_count = COUNT_SAME;
    cg_track_inst.sample();
  endtask

  // CLEAR EVENTS
  // A clear event counts only when it clears a V valid flag that was set. The hardware reset clears
  // the flags asynchronously, so the flags of the cycle before it are kept for the check.
  logic [SUBBAND_MAX-1:0] vvalid_before = '0;

  always @(posedge clk) vvalid_before <= vvalid;

  always @(negedge rst_n) begin
    if (|vvalid_before) sample_clear(CLEAR_HW_RESET);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (decision) begin
        cov_decision = decision_reason();
        cov_clear    = CLEAR_NONE;
        cov_capture  = CAPTURE_NONE;
        cov_count    = COUNT_NONE;
        cg_track_inst.sample();
      end
      if (sel_seq_done && seq_sel_warm) sample_capture();
      if (|(cov_seq_avg_clear & vvalid)) sample_clear(CLEAR_AVG);
      if (ctl_all_soft_reset && state_wback) sample_clear(CLEAR_WBACK_SOFT_RESET);
      if (tim_seq_restart && |vvalid) sample_clear(CLEAR_RESTART);
      if (seq_ctl_track_loss) sample_clear(CLEAR_LOSS);
    end
  end

endmodule

bind cm_job_seq cm_track_cov u_cm_track_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_all_soft_reset (ctl_all_soft_reset),
    .decision           (decision),
    .track_en           (occ_cfg.track_en),
    .occ_cold           (occ_cold),
    .cov_seq_avg_restart(cov_seq_avg_restart),
    .vvalid_now         (vvalid[subband] && !vvalid_clear[subband]),
    .count_now          (count[subband]),
    .refresh            (occ_cfg.refresh),
    .warm_now           (warm_now),
    .vvalid             (vvalid),
    .cov_seq_avg_clear  (cov_seq_avg_clear),
    .tim_seq_restart    (tim_seq_restart),
    .state_wback        (state == SEQ_WBACK),
    .seq_ctl_track_loss (seq_ctl_track_loss),
    .sel_seq_done       (sel_seq_done),
    .seq_sel_warm       (seq_sel_warm),
    .sel_seq_loss       (sel_seq_loss),
    .seq_sel_n_beam     (seq_sel_n_beam),
    .seq_sel_count      (seq_sel_count)
);
