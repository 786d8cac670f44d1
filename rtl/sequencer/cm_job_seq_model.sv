// Reference model of the job sequencer's tracking rules, built from its ports for the checker and the proof.
module cm_job_seq_model
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               ctl_all_soft_reset,
    input  logic                                               seq_cov_occ_take,
    input  cm_epoch_cfg_t                                      cov_seq_occ_cfg,
    input  logic                                               cov_seq_occ_cold,
    input  logic                                               seq_cov_avg_start,
    input  logic                               [SUBBAND_W-1:0] seq_cov_avg_subband,
    input  logic                                               cov_seq_avg_done,
    input  logic                                               cov_seq_avg_restart,
    input  logic                             [SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input  logic                                               tim_seq_restart,
    input  logic                                               nrm_seq_done,
    input  logic                                               nrm_seq_no_energy,
    input  logic                                               jac_seq_done,
    input  logic                                               seq_sel_start,
    input  logic                                               sel_seq_done,
    input  logic                                               sel_seq_loss,
    input  logic                                   [N_ANT-1:0] sel_seq_mask,
    input  logic                                               trk_seq_wb_done,
    output logic                                               occ_cold,
    output logic                               [SUBBAND_W-1:0] job_subband,
    output logic                                               load_open,
    output logic                                               decomp_open,
    output logic                                               bank_open,
    output logic                                               job_running,
    output logic                                               decision,
    output logic                                               wb_next,
    output logic                                               wb_end,
    output logic                                               loss_event,
    output logic                             [SUBBAND_MAX-1:0] clear_event,
    output logic                                               job_warm,
    output logic                                               job_loss,
    output logic                                               clear_pending,
    output logic                             [SUBBAND_MAX-1:0] model_vvalid,
    output logic          [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] model_count,
    output logic          [SUBBAND_MAX-1:0][        N_ANT-1:0] model_mask,
    output logic          [SUBBAND_MAX-1:0][  TRK_COUNT_W-1:0] model_mask_count,
    output logic          [  TRK_CAPTURE_W-1:0]                occ_capture_thr
);

  // JOB PHASES AT THE PORTS
  // Each phase flag is high from the first cycle of its sequencer state to the cycle of the pulse that ends
  // it. A pulse in the first cycle of a phase still ends it, and a soft reset ends every phase.
  logic                     occ_track_en;
  logic [TRK_REFRESH_W-1:0] occ_refresh;
  logic [              4:0] occ_n_beam;
  logic [    SUBBAND_W-1:0] subband_now;
  logic                     job_energy;
  logic                     avg_open;
  logic                     select_open;
  logic                     wb_open;
  logic                     avg_running;
  logic                     select_running;
  logic                     jacobi_end;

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
      occ_n_beam   <= '0;
      occ_capture_thr <= '0;
      occ_cold     <= 1'b0;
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
        occ_n_beam   <= cov_seq_occ_cfg.n_beam;
        occ_capture_thr <= cov_seq_occ_cfg.capture_thr;
        occ_cold     <= cov_seq_occ_cold;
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
  logic                                      stale_now;
  logic                                      warm_now;

  // The capture test is the selector's, and only a warm job acts on it
  assign loss_event = select_running && sel_seq_done && job_warm && sel_seq_loss && !ctl_all_soft_reset;

  // Clear events as the V valid table lists them. A skipped occasion is not one of them.
  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_clear
    logic own;
    assign own = subband_now == SUBBAND_W'(s);
    assign clear_event[s] = cov_seq_avg_clear[s] || tim_seq_restart ||
        (own && ctl_all_soft_reset && wb_open) || (own && loss_event);
  end

  assign stale_now = clear_event[subband_now];
  // Every job of the first occasion after a skip is cold
  assign warm_now  = occ_track_en && !occ_cold && model_vvalid[subband_now] && !stale_now && !cov_seq_avg_restart &&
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

  // CAPTURE MASK MODEL
  // The mask shown at the selector's done and the occasion's beam count are stored by the write-back's end
  logic [N_ANT-1:0] done_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_mask        <= '0;
      model_mask       <= '0;
      model_mask_count <= '0;
    end else begin
      if (select_running && sel_seq_done && !ctl_all_soft_reset) done_mask <= sel_seq_mask;
      if (wb_end) begin
        model_mask[job_subband]       <= done_mask;
        model_mask_count[job_subband] <= TRK_COUNT_W'(occ_n_beam);
      end
    end
  end

endmodule
