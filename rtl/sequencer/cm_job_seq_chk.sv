// Assertions for cm_job_seq, bound into every instance.
module cm_job_seq_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_sel_start,
    input logic                   seq_sel_write,
    input logic [  SUBBAND_W-1:0] seq_sel_subband,
    input logic [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input logic                   seq_ws_set_valid,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_keep,
    input logic                   sel_seq_done,
    input logic                   seq_cov_avg_start,
    input logic                   seq_ws_job_valid,

    // tracking, at the ports
    input logic                   ctl_all_soft_reset,
    input logic                   seq_cov_occ_take,
    input cm_epoch_cfg_t          cov_seq_occ_cfg,
    input logic                   cov_seq_occ_cold,
    input logic [  SUBBAND_W-1:0] seq_cov_avg_subband,
    input logic                   cov_seq_avg_done,
    input logic                   cov_seq_avg_restart,
    input logic [SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input logic                   tim_seq_restart,
    input logic                   seq_nrm_start,
    input logic                   nrm_seq_done,
    input logic                   nrm_seq_no_energy,
    input logic                   jac_seq_done,
    input logic                   seq_trk_warm,
    input logic [  SUBBAND_W-1:0] seq_trk_subband,
    input logic                   seq_trk_wb_start,
    input logic                   trk_seq_wb_done,
    input logic                   seq_sel_warm,
    input logic                   seq_ctl_track_loss,

    // capture test
    input logic [        N_ANT-1:0] seq_trk_mask,
    input logic [  TRK_COUNT_W-1:0] seq_sel_count,
    input logic [TRK_CAPTURE_W-1:0] seq_sel_capture_thr,
    input logic                     sel_seq_loss,
    input logic [        N_ANT-1:0] sel_seq_mask,

    // flags and counts inside the sequencer
    input logic [SUBBAND_MAX-1:0]                    vvalid,
    input logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BANK OWNERSHIP
  logic [SUBBAND_MAX-1:0] bank_free_s1;

  always_ff @(posedge clk) bank_free_s1 <= ws_seq_bank_free;

  a_write_only_free_bank :
  assert property (seq_sel_start && seq_sel_write |-> bank_free_s1[seq_sel_subband]);

  // SET RECORD
  a_set_after_job :
  assert property (seq_ws_set_valid |-> $past(sel_seq_done));

  a_set_mask :
  assert property (seq_ws_set_valid |-> seq_ws_set_mask[0] && (seq_ws_set_keep & ~seq_ws_set_mask) == '0);

  a_job_announced :
  assert property (seq_cov_avg_start == seq_ws_job_valid);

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

  // JOB ORDER
  a_nrm_start_at_decision :
  assert property (seq_nrm_start == $past(decision));

  a_sel_start_after_jacobi :
  assert property (seq_sel_start |-> bank_open);

  a_wb_start :
  assert property (seq_trk_wb_start == $past(wb_next));

  a_subband_held :
  assert property (job_running |-> seq_trk_subband == job_subband);

  // COLD OR WARM
  // Equality, so a sequencer that never goes warm fails as well as one that goes warm too often
  a_warm_decision :
  assert property (seq_trk_warm == (job_warm && (load_open || decomp_open)));

  a_warm_report :
  assert property (seq_sel_start |-> seq_sel_warm == job_warm);

  a_count_model :
  assert property (count == model_count);

  // SKIP MARK
  a_marked_cold :
  assert property ((load_open || decomp_open || seq_sel_start) && occ_cold |-> !seq_trk_warm && !seq_sel_warm);

  // The write-back of a marked job sets V valid like that of any cold job
  a_marked_wb_sets :
  assert property (wb_end && occ_cold && !job_loss && !clear_pending && !clear_event[job_subband]
      |=> vvalid[job_subband]);

  // V VALID RULE
  a_vvalid_model :
  assert property (vvalid == model_vvalid);

  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_subband
    a_vvalid_rise :
    assert property ($rose(vvalid[s]) |->
        $past(wb_end && (job_subband == SUBBAND_W'(s)) && !job_loss && !clear_pending));

    a_vvalid_clear :
    assert property (clear_event[s] |=> !vvalid[s]);
  end

  // LOSS REPORT
  // One alarm pulse in the cycle after the selector's done of a warm job that failed the capture test
  a_loss_alarm :
  assert property (seq_ctl_track_loss == $past(loss_event));

  a_loss_clears :
  assert property (loss_event |=> !vvalid[$past(job_subband)]);

  // CAPTURE MASK
  logic select_hold;  // from the selector's start to its done

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_hold <= 1'b0;
    else if (ctl_all_soft_reset || sel_seq_done) select_hold <= 1'b0;
    else if (seq_sel_start) select_hold <= 1'b1;
  end

  a_trk_mask :
  assert property (job_running |-> seq_trk_mask == model_mask[job_subband]);

  a_sel_count :
  assert property (seq_sel_start |-> seq_sel_count == model_mask_count[job_subband] &&
      seq_sel_capture_thr == occ_capture_thr);

  a_sel_capture_held :
  assert property (select_hold |-> $stable(seq_sel_count) && $stable(seq_sel_capture_thr));

endmodule

bind cm_job_seq cm_job_seq_chk #(
    .N_ANT(N_ANT)
) u_cm_job_seq_chk (
    .*
);
