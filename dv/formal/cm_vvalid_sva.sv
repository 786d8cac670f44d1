// Tracking rules of the job sequencer against its port model, bound for simulation and read by the V valid proof.
module cm_vvalid_sva
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 ctl_all_soft_reset,
    input logic                                                 seq_cov_occ_take,
    input cm_epoch_cfg_t                                        cov_seq_occ_cfg,
    input logic                                                 cov_seq_occ_cold,
    input logic                                                 seq_cov_avg_start,
    input logic          [    SUBBAND_W-1:0]                    seq_cov_avg_subband,
    input logic                                                 cov_seq_avg_done,
    input logic                                                 cov_seq_avg_restart,
    input logic          [  SUBBAND_MAX-1:0]                    cov_seq_avg_clear,
    input logic                                                 tim_seq_restart,
    input logic                                                 seq_nrm_start,
    input logic                                                 nrm_seq_done,
    input logic                                                 nrm_seq_no_energy,
    input logic                                                 jac_seq_done,
    input logic                                                 seq_trk_warm,
    input logic          [    SUBBAND_W-1:0]                    seq_trk_subband,
    input logic          [        N_ANT-1:0]                    seq_trk_mask,
    input logic                                                 seq_trk_wb_start,
    input logic                                                 trk_seq_wb_done,
    input logic                                                 seq_sel_start,
    input logic                                                 seq_sel_warm,
    input logic          [  TRK_COUNT_W-1:0]                    seq_sel_count,
    input logic          [TRK_CAPTURE_W-1:0]                    seq_sel_capture_thr,
    input logic                                                 sel_seq_done,
    input logic                                                 sel_seq_loss,
    input logic          [        N_ANT-1:0]                    sel_seq_mask,
    input logic                                                 seq_ctl_track_loss,
    input logic          [  SUBBAND_MAX-1:0]                    vvalid,
    input logic          [  SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] count
);

  // TRACKING MODEL
  logic                                        occ_cold;
  logic [    SUBBAND_W-1:0]                    job_subband;
  logic                                        load_open;
  logic                                        decomp_open;
  logic                                        bank_open;
  logic                                        job_running;
  logic                                        decision;
  logic                                        wb_next;
  logic                                        wb_end;
  logic                                        loss_event;
  logic [  SUBBAND_MAX-1:0]                    clear_event;
  logic                                        job_warm;
  logic                                        job_loss;
  logic                                        clear_pending;
  logic [  SUBBAND_MAX-1:0]                    model_vvalid;
  logic [  SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] model_count;
  logic [  SUBBAND_MAX-1:0][        N_ANT-1:0] model_mask;
  logic [  SUBBAND_MAX-1:0][  TRK_COUNT_W-1:0] model_mask_count;
  logic [TRK_CAPTURE_W-1:0]                    occ_capture_thr;

  cm_job_seq_model #(.N_ANT(N_ANT)) u_model (.*);

  // PREVIOUS CYCLE
  // The properties are immediate assertions on the clock with these copies in place of $past, because the proof
  // reads them with a front end that takes no concurrent assertion.
  logic                     decision_d1;
  logic                     wb_next_d1;
  logic                     loss_event_d1;
  logic [  SUBBAND_MAX-1:0] clear_event_d1;
  logic [    SUBBAND_W-1:0] job_subband_d1;
  logic [  SUBBAND_MAX-1:0] vvalid_d1;
  logic [  SUBBAND_MAX-1:0] rise_allowed_d1;  // a write-back end that may set the flag
  logic [  SUBBAND_MAX-1:0] marked_set_d1;  // a marked job's write-back that must set its flag
  logic                     select_hold;  // from the cycle after the selector's start to its done
  logic [  TRK_COUNT_W-1:0] sel_count_d1;
  logic [TRK_CAPTURE_W-1:0] sel_capture_thr_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_d1        <= 1'b0;
      wb_next_d1         <= 1'b0;
      loss_event_d1      <= 1'b0;
      clear_event_d1     <= '0;
      job_subband_d1     <= '0;
      vvalid_d1          <= '0;
      rise_allowed_d1    <= '0;
      marked_set_d1      <= '0;
      select_hold        <= 1'b0;
      sel_count_d1       <= '0;
      sel_capture_thr_d1 <= '0;
    end else begin
      decision_d1 <= decision;
      wb_next_d1 <= wb_next;
      loss_event_d1 <= loss_event;
      clear_event_d1 <= clear_event;
      job_subband_d1 <= job_subband;
      vvalid_d1 <= vvalid;
      rise_allowed_d1 <= (wb_end && !job_loss && !clear_pending) ? SUBBAND_MAX'(1) << job_subband : '0;
      marked_set_d1      <= (wb_end && occ_cold && !job_loss && !clear_pending) ?
          (SUBBAND_MAX'(1) << job_subband) & ~clear_event : '0;
      sel_count_d1 <= seq_sel_count;
      sel_capture_thr_d1 <= seq_sel_capture_thr;
      if (ctl_all_soft_reset || sel_seq_done) select_hold <= 1'b0;
      else if (seq_sel_start) select_hold <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // JOB ORDER
      a_nrm_start_at_decision : assert (seq_nrm_start == decision_d1);
      a_sel_start_after_jacobi : assert (!seq_sel_start || bank_open);
      a_wb_start : assert (seq_trk_wb_start == wb_next_d1);
      a_subband_held : assert (!job_running || seq_trk_subband == job_subband);

      // COLD OR WARM
      // Equality, so a sequencer that never goes warm fails as well as one that goes warm too often
      a_warm_decision : assert (seq_trk_warm == (job_warm && (load_open || decomp_open)));
      a_warm_report : assert (!seq_sel_start || seq_sel_warm == job_warm);
      a_count_model : assert (count == model_count);

      // SKIP MARK
      // The write-back of a marked job sets V valid like that of any cold job
      a_marked_cold :
      assert (!((load_open || decomp_open || seq_sel_start) && occ_cold) || (!seq_trk_warm && !seq_sel_warm));
      a_marked_wb_sets : assert ((marked_set_d1 & ~vvalid) == '0);

      // V VALID RULE
      a_vvalid_model : assert (vvalid == model_vvalid);
      a_vvalid_rise : assert ((vvalid & ~vvalid_d1 & ~rise_allowed_d1) == '0);
      a_vvalid_clear : assert ((vvalid & clear_event_d1) == '0);

      // LOSS REPORT
      // One alarm pulse in the cycle after the selector's done of a warm job that failed the capture test
      a_loss_alarm : assert (seq_ctl_track_loss == loss_event_d1);
      a_loss_clears : assert (!loss_event_d1 || !vvalid[job_subband_d1]);

      // CAPTURE MASK
      a_trk_mask : assert (!job_running || seq_trk_mask == model_mask[job_subband]);
      a_sel_count :
      assert (!seq_sel_start || (seq_sel_count == model_mask_count[job_subband] &&
                                               seq_sel_capture_thr == occ_capture_thr));
      a_sel_capture_held :
      assert (!select_hold || (seq_sel_count == sel_count_d1 && seq_sel_capture_thr == sel_capture_thr_d1));
    end
  end

endmodule

bind cm_job_seq cm_vvalid_sva #(.N_ANT(N_ANT)) u_cm_vvalid_sva (.*);
