// Assertions for cm_job_seq, bound into every instance.
module cm_job_seq_chk
  import cm_pkg::*;
(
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

    // tracking
    input logic                     ctl_all_soft_reset,
    input logic                     track_en,
    input logic [TRK_REFRESH_W-1:0] refresh,
    input logic [    SUBBAND_W-1:0] subband,
    input logic [  SUBBAND_MAX-1:0] vvalid,
    input logic                     state_avg,
    input logic                     state_load,
    input logic                     state_decomp,
    input logic                     state_wback,
    input logic [  SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input logic                     cov_seq_no_bank,
    input logic                     cov_seq_avg_restart,
    input logic                     tim_seq_restart,
    input logic                     jac_seq_done,
    input logic                     jac_seq_loss,
    input logic                     seq_nrm_start,
    input logic                     seq_sel_warm,
    input logic                     seq_sel_loss,
    input logic                     seq_trk_warm,
    input logic                     seq_trk_wb_start,
    input logic                     trk_seq_wb_done,
    input logic                     seq_ctl_track_loss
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

  // JOB OBSERVED AT THE PORTS
  // The decision shows as the normalizer start, one cycle after the cycle it was taken in. The pending
  // copy takes the events of that cycle, because events of the decision cycle already gave a cold job.
  localparam logic [TRK_REFRESH_W-1:0] COUNT_MAX = TRK_REFRESH_W'(256);

  logic                                      loss_event;
  logic                                      warm_allowed;
  logic [SUBBAND_MAX-1:0]                    clear_event;
  logic                                      pending_seen;
  logic                                      loss_seen;
  logic                                      wb_running;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] warm_count;

  assign loss_event = state_decomp && jac_seq_done && seq_sel_warm && jac_seq_loss && !ctl_all_soft_reset;

  assign warm_allowed = state_avg && vvalid[subband] && track_en && !cov_seq_avg_restart &&
      (warm_count[subband] < refresh);

  always_comb begin
    for (int s = 0; s < SUBBAND_MAX; s++) begin
      clear_event[s] = cov_seq_avg_clear[s] || cov_seq_no_bank || tim_seq_restart ||
          ((subband == SUBBAND_W'(s)) && (loss_event || (ctl_all_soft_reset && state_wback)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_seen <= 1'b0;
      loss_seen    <= 1'b0;
      wb_running   <= 1'b0;
      warm_count   <= '0;
    end else begin
      if (seq_nrm_start) begin
        pending_seen <= clear_event[subband];
        loss_seen    <= 1'b0;
        if (seq_sel_warm && (warm_count[subband] != COUNT_MAX))
          warm_count[subband] <= warm_count[subband] + 1'b1;
      end else begin
        if (clear_event[subband]) pending_seen <= 1'b1;
        if (loss_event) loss_seen <= 1'b1;
      end

      if (state_wback && trk_seq_wb_done && !ctl_all_soft_reset && !seq_sel_warm) warm_count[subband] <= '0;

      if (ctl_all_soft_reset || trk_seq_wb_done) wb_running <= 1'b0;
      else if (seq_trk_wb_start) wb_running <= 1'b1;
    end
  end

  // V VALID RULE
  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_subband
    a_vvalid_rise :
    assert property ($rose(
        vvalid[s]
    ) |-> $past(
        state_wback && trk_seq_wb_done && !ctl_all_soft_reset && (subband == SUBBAND_W'(s)) &&
        !pending_seen && !loss_seen
    ));

    a_vvalid_clear :
    assert property (clear_event[s] |=> !vvalid[s]);
  end

  // Both ways, so a sequencer that never goes warm fails as well. The decision is formed outside $past,
  // because the coverage simulator rejects a variable bit select inside it.
  logic warm_decided;

  assign warm_decided = warm_allowed && !clear_event[subband];

  a_warm_decision :
  assert property (seq_nrm_start |-> seq_sel_warm == $past(warm_decided));

  a_vvalid_set :
  assert property (state_wback && trk_seq_wb_done && !ctl_all_soft_reset && !pending_seen && !loss_seen &&
                   !clear_event[subband] |=> vvalid[$past(subband)]);

  // LOSS REPORT
  a_loss_alarm :
  assert property (seq_ctl_track_loss == $past(loss_event));

  a_loss_flag :
  assert property (seq_sel_start |-> seq_sel_loss == loss_seen);

  a_loss_only_warm :
  assert property (seq_sel_loss |-> seq_sel_warm);

  // WRITE-BACK ORDER
  a_wb_start_in_wback :
  assert property (seq_trk_wb_start |-> state_wback && !wb_running);

  a_wb_apart_from_job :
  assert property (wb_running |-> state_wback && !seq_trk_warm && !seq_nrm_start);

  a_warm_level_in_job :
  assert property (seq_trk_warm |-> state_load || state_decomp);

endmodule

bind cm_job_seq cm_job_seq_chk u_cm_job_seq_chk (
    .*,
    .track_en    (occ_cfg.track_en),
    .refresh     (occ_cfg.refresh),
    .state_avg   (state == SEQ_AVG),
    .state_load  (state == SEQ_LOAD),
    .state_decomp(state == SEQ_DECOMP),
    .state_wback (state == SEQ_WBACK)
);
