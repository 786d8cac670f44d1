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
    input logic                            cov_seq_avg_done,
    input logic                            cov_seq_avg_restart,
    input logic signed   [    TRACE_W-1:0] cov_seq_trace,
    input logic          [SUBBAND_MAX-1:0] cov_seq_avg_clear,
    input logic                            cov_seq_no_bank,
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
      .seq_cov_avg_start   (seq_cov_avg_start),
      .seq_cov_avg_bank    (),
      .seq_cov_avg_subband (seq_cov_avg_subband),
      .seq_cov_avg_k       (),
      .seq_cov_avg_release (),
      .cov_seq_avg_done    (cov_seq_avg_done),
      .cov_seq_avg_restart (cov_seq_avg_restart),
      .cov_seq_trace       (cov_seq_trace),
      .cov_seq_avg_clear   (cov_seq_avg_clear),
      .cov_seq_no_bank     (cov_seq_no_bank),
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
  // The control refuses a REFRESH outside 1 to 256, and an offered occasion keeps its settings until the
  // cycle it is taken in.
  logic                     track_en_offered;
  logic [TRK_REFRESH_W-1:0] refresh_offered;

  always_ff @(posedge clk) begin
    track_en_offered <= cov_seq_occ_cfg.track_en;
    refresh_offered  <= cov_seq_occ_cfg.refresh;
  end

  always_comb begin
    if (!init) begin
      assume (cov_seq_occ_cfg.refresh >= TRK_REFRESH_W'(1) && cov_seq_occ_cfg.refresh <= TRK_REFRESH_W'(256));
      if (seq_cov_occ_take) begin
        assume (cov_seq_occ_cfg.track_en == track_en_offered && cov_seq_occ_cfg.refresh == refresh_offered);
      end
    end
  end

  // JOB PHASES AT THE PORTS
  // Each phase flag is high from the first cycle of its sequencer state to the cycle of the pulse that ends
  // it. A pulse in the first cycle of a phase still ends it, and a soft reset ends every phase.
  logic                     occ_track_en = '0;
  logic [TRK_REFRESH_W-1:0] occ_refresh = '0;
  logic [    SUBBAND_W-1:0] job_subband = '0;
  logic [    SUBBAND_W-1:0] subband_now;
  logic                     job_energy = '0;
  logic                     avg_open = '0;
  logic                     load_open = '0;
  logic                     decomp_open = '0;
  logic                     bank_open = '0;
  logic                     select_open = '0;
  logic                     wb_open = '0;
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

  always_ff @(posedge clk) begin
    if (init) begin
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
  logic [SUBBAND_MAX-1:0]                    model_vvalid = '0;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] model_count = '0;
  logic                                      job_warm = '0;
  logic                                      job_loss = '0;
  logic                                      clear_pending = '0;
  logic                                      loss_event;
  logic                                      stale_now;
  logic                                      warm_now;
  logic [SUBBAND_MAX-1:0]                    clear_event;

  assign loss_event = jacobi_end && job_warm && jac_seq_loss;

  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_clear
    logic own;
    assign own = subband_now == SUBBAND_W'(s);
    assign clear_event[s] = cov_seq_avg_clear[s] || cov_seq_no_bank || tim_seq_restart ||
        (own && ctl_all_soft_reset && wb_open) || (own && loss_event);
  end

  assign stale_now = clear_event[subband_now];
  assign warm_now  = occ_track_en && model_vvalid[subband_now] && !stale_now && !cov_seq_avg_restart &&
      (model_count[subband_now] < occ_refresh);

  always_ff @(posedge clk) begin
    if (init) begin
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

  // PREVIOUS CYCLE
  logic                   decision_d1 = '0;
  logic                   wb_next_d1 = '0;
  logic                   loss_event_d1 = '0;
  logic [SUBBAND_MAX-1:0] clear_event_d1 = '0;

  always_ff @(posedge clk) begin
    decision_d1    <= decision;
    wb_next_d1     <= wb_next;
    loss_event_d1  <= loss_event;
    clear_event_d1 <= clear_event;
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
