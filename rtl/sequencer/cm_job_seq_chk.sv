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

    // tracking, at the ports
    input logic                   ctl_all_soft_reset,
    input logic                   seq_cov_occ_take,
    input cm_epoch_cfg_t          cov_seq_occ_cfg,
    input logic [  SUBBAND_W-1:0] seq_cov_avg_subband,
    input logic                   cov_seq_avg_done,
    input logic                   cov_seq_avg_restart,
    input logic [SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input logic                   cov_seq_no_bank,
    input logic                   tim_seq_restart,
    input logic                   seq_nrm_start,
    input logic                   nrm_seq_done,
    input logic                   nrm_seq_no_energy,
    input logic                   jac_seq_done,
    input logic                   jac_seq_loss,
    input logic                   seq_trk_warm,
    input logic [  SUBBAND_W-1:0] seq_trk_subband,
    input logic                   seq_trk_wb_start,
    input logic                   trk_seq_wb_done,
    input logic                   seq_sel_warm,
    input logic                   seq_sel_loss,
    input logic                   seq_ctl_track_loss,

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

  // JOB PHASES AT THE PORTS
  // Each phase flag is high from the first cycle of its sequencer state to the cycle of the pulse that ends
  // it. A pulse in the first cycle of a phase still ends it, and a soft reset ends every phase.
  logic                     occ_track_en;
  logic [TRK_REFRESH_W-1:0] occ_refresh;
  logic [    SUBBAND_W-1:0] job_subband;
  logic [    SUBBAND_W-1:0] subband_now;
  logic                     job_energy;
  logic                     avg_open;
  logic                     load_open;
  logic                     decomp_open;
  logic                     bank_open;
  logic                     select_open;
  logic                     wb_open;
  logic                     avg_running;
  logic                     select_running;
  logic                     job_running;
  logic                     decision;
  logic                     jacobi_end;
  logic                     wb_next;
  logic                     wb_end;

  assign subband_now    = seq_cov_avg_start ? seq_cov_avg_subband : job_subband;
  assign avg_running    = seq_cov_avg_start || avg_open;
  assign select_running = seq_sel_start || select_open;
  assign job_running    = load_open || decomp_open || bank_open || select_running || wb_open;
  assign decision       = avg_running && cov_seq_avg_done && !ctl_all_soft_reset;
  assign jacobi_end     = decomp_open && jac_seq_done && !ctl_all_soft_reset;
  assign wb_next        = select_running && sel_seq_done && job_energy && !ctl_all_soft_reset;
  assign wb_end         = wb_open && trk_seq_wb_done && !ctl_all_soft_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_track_en <= 1'b0;
      occ_refresh  <= '0;
      job_subband  <= '0;
      job_energy   <= 1'b0;
      avg_open     <= 1'b0;
      load_open    <= 1'b0;
      decomp_open  <= 1'b0;
      bank_open    <= 1'b0;
      select_open  <= 1'b0;
      wb_open      <= 1'b0;
    end else begin
      if (seq_cov_occ_take) begin
        occ_track_en <= cov_seq_occ_cfg.track_en;
        occ_refresh  <= cov_seq_occ_cfg.refresh;
      end
      if (seq_cov_avg_start) job_subband <= seq_cov_avg_subband;
      if (load_open && nrm_seq_done) job_energy <= !nrm_seq_no_energy;

      if (ctl_all_soft_reset) begin
        avg_open    <= 1'b0;
        load_open   <= 1'b0;
        decomp_open <= 1'b0;
        bank_open   <= 1'b0;
        select_open <= 1'b0;
        wb_open     <= 1'b0;
      end else begin
        avg_open    <= avg_running && !cov_seq_avg_done;
        load_open   <= decision || (load_open && !nrm_seq_done);
        decomp_open <= (load_open && nrm_seq_done) || (decomp_open && !jac_seq_done);
        bank_open   <= jacobi_end || (bank_open && !seq_sel_start);
        select_open <= select_running && !sel_seq_done;
        wb_open     <= wb_next || (wb_open && !trk_seq_wb_done);
      end
    end
  end

  // V VALID MODEL
  logic [SUBBAND_MAX-1:0]                    model_vvalid;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] model_count;
  logic                                      job_warm;
  logic                                      job_loss;
  logic                                      clear_pending;
  logic                                      loss_event;
  logic                                      stale_now;
  logic                                      warm_now;
  logic [SUBBAND_MAX-1:0]                    clear_event;

  assign loss_event = jacobi_end && job_warm && jac_seq_loss;

  // Clear events as the V valid table lists them
  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_clear
    logic own;
    assign own = subband_now == SUBBAND_W'(s);
    assign clear_event[s] = cov_seq_avg_clear[s] || cov_seq_no_bank || tim_seq_restart ||
        (own && ctl_all_soft_reset && wb_open) || (own && loss_event);
  end

  assign stale_now = clear_event[subband_now];
  assign warm_now  = occ_track_en && model_vvalid[subband_now] && !stale_now && !cov_seq_avg_restart &&
      (model_count[subband_now] < occ_refresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_vvalid  <= '0;
      model_count   <= '0;
      job_warm      <= 1'b0;
      job_loss      <= 1'b0;
      clear_pending <= 1'b0;
    end else begin
      if (decision) begin
        job_warm      <= warm_now;
        job_loss      <= 1'b0;
        clear_pending <= 1'b0;
      end else if (job_running) begin
        if (loss_event) job_loss <= 1'b1;
        if (stale_now) clear_pending <= 1'b1;
      end

      for (int s = 0; s < SUBBAND_MAX; s++) begin
        if (subband_now == SUBBAND_W'(s)) begin
          if (decision && warm_now) model_count[s] <= model_count[s] + 1'b1;
          else if (wb_end && !job_warm) model_count[s] <= '0;
        end

        if (clear_event[s]) model_vvalid[s] <= 1'b0;
        else if (wb_end && (subband_now == SUBBAND_W'(s))) model_vvalid[s] <= !job_loss && !clear_pending;
      end
    end
  end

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
  a_loss_alarm :
  assert property (seq_ctl_track_loss == $past(loss_event));

  a_loss_flag :
  assert property (seq_sel_start |-> seq_sel_loss == job_loss);

  a_loss_only_warm :
  assert property (seq_sel_loss |-> seq_sel_warm);

endmodule

bind cm_job_seq cm_job_seq_chk u_cm_job_seq_chk (.*);
