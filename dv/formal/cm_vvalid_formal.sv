// Proof harness for the V valid rule of the job sequencer, with every input free.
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

  localparam logic [TRK_REFRESH_W-1:0] COUNT_MAX = TRK_REFRESH_W'(256);

  // The front end does not reach enum names inside an instance, so the encodings are repeated here
  localparam logic [2:0] SEQ_AVG = 3'd2;
  localparam logic [2:0] SEQ_LOAD = 3'd3;
  localparam logic [2:0] SEQ_DECOMP = 3'd4;
  localparam logic [2:0] SEQ_WBACK = 3'd7;

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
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
      .seq_cov_occ_take    (),
      .cov_seq_occ_bank    (cov_seq_occ_bank),
      .cov_seq_occ_abs_slot(cov_seq_occ_abs_slot),
      .cov_seq_occ_cfg     (cov_seq_occ_cfg),
      .seq_cov_avg_start   (),
      .seq_cov_avg_bank    (),
      .seq_cov_avg_subband (),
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

  // The flags, the state and the occasion's settings are read inside the sequencer. Everything else the
  // rule depends on is rebuilt here from the ports.
  logic [  SUBBAND_MAX-1:0] vvalid;
  logic                     state_avg;
  logic                     state_load;
  logic                     state_decomp;
  logic                     state_wback;
  logic                     track_en;
  logic [TRK_REFRESH_W-1:0] refresh;

  assign vvalid       = u_seq.vvalid;
  assign state_avg    = (u_seq.state == SEQ_AVG);
  assign state_load   = (u_seq.state == SEQ_LOAD);
  assign state_decomp = (u_seq.state == SEQ_DECOMP);
  assign state_wback  = (u_seq.state == SEQ_WBACK);
  assign track_en     = u_seq.occ_cfg.track_en;
  assign refresh      = u_seq.occ_cfg.refresh;

  // JOB OBSERVED AT THE PORTS
  logic                                      loss_event;
  logic                                      warm_allowed;
  logic [SUBBAND_MAX-1:0]                    clear_event;
  logic                                      pending_seen;
  logic                                      loss_seen;
  logic                                      wb_running;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] warm_count;

  assign loss_event = state_decomp && jac_seq_done && seq_sel_warm && jac_seq_loss && !ctl_all_soft_reset;
  assign warm_allowed = state_avg && vvalid[seq_trk_subband] && track_en && !cov_seq_avg_restart &&
      (warm_count[seq_trk_subband] < refresh);

  always_comb begin
    for (int s = 0; s < SUBBAND_MAX; s++) begin
      clear_event[s] = cov_seq_avg_clear[s] || cov_seq_no_bank || tim_seq_restart ||
          ((seq_trk_subband == SUBBAND_W'(s)) && (loss_event || (ctl_all_soft_reset && state_wback)));
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      pending_seen <= 1'b0;
      loss_seen    <= 1'b0;
      wb_running   <= 1'b0;
      warm_count   <= '0;
    end else begin
      if (seq_nrm_start) begin
        pending_seen <= clear_event[seq_trk_subband];
        loss_seen    <= 1'b0;
        if (seq_sel_warm && (warm_count[seq_trk_subband] != COUNT_MAX))
          warm_count[seq_trk_subband] <= warm_count[seq_trk_subband] + 1'b1;
      end else begin
        if (clear_event[seq_trk_subband]) pending_seen <= 1'b1;
        if (loss_event) loss_seen <= 1'b1;
      end

      if (state_wback && trk_seq_wb_done && !ctl_all_soft_reset && !seq_sel_warm) warm_count[seq_trk_subband] <= '0;

      if (ctl_all_soft_reset || trk_seq_wb_done) wb_running <= 1'b0;
      else if (seq_trk_wb_start) wb_running <= 1'b1;
    end
  end

  // PREVIOUS CYCLE
  logic [SUBBAND_MAX-1:0] vvalid_d1;
  logic [SUBBAND_MAX-1:0] clear_event_d1;
  logic                   wb_end_d1;
  logic [  SUBBAND_W-1:0] subband_d1;
  logic                   pending_seen_d1;
  logic                   loss_seen_d1;
  logic                   warm_allowed_d1;
  logic                   loss_event_d1;

  always_ff @(posedge clk) begin
    vvalid_d1       <= vvalid;
    clear_event_d1  <= clear_event;
    wb_end_d1       <= state_wback && trk_seq_wb_done && !ctl_all_soft_reset;
    subband_d1      <= seq_trk_subband;
    pending_seen_d1 <= pending_seen;
    loss_seen_d1    <= loss_seen;
    warm_allowed_d1 <= warm_allowed;
    loss_event_d1   <= loss_event;
  end

  // PROPERTIES
  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_subband
    always_comb begin
      if (!init) begin
        if (vvalid[s] && !vvalid_d1[s]) begin
          a_vvalid_rise :
          assert (wb_end_d1 && (subband_d1 == SUBBAND_W'(s)) && !pending_seen_d1 && !loss_seen_d1);
        end
        if (clear_event_d1[s]) begin
          a_vvalid_clear : assert (!vvalid[s]);
        end
      end
    end
  end

  always_comb begin
    if (!init) begin
      if (seq_nrm_start && seq_sel_warm) begin
        a_warm_decision : assert (warm_allowed_d1);
      end
      a_loss_alarm : assert (seq_ctl_track_loss == loss_event_d1);
      if (seq_sel_start) begin
        a_loss_flag : assert (seq_sel_loss == loss_seen);
      end
      if (seq_sel_loss) begin
        a_loss_only_warm : assert (seq_sel_warm);
      end
      if (seq_trk_wb_start) begin
        a_wb_start_in_wback : assert (state_wback && !wb_running);
      end
      if (wb_running) begin
        a_wb_apart_from_job : assert (state_wback && !seq_trk_warm && !seq_nrm_start);
      end
      if (seq_trk_warm) begin
        a_warm_level_in_job : assert (state_load || state_decomp);
      end

      // Copies kept here match the sequencer's own outside the cycle after a decision, which lets
      // induction close
      if (!seq_nrm_start) begin
        a_count_copy : assert (warm_count == u_seq.count);
        a_pending_copy : assert (pending_seen == u_seq.clear_pending);
        a_loss_copy : assert (loss_seen == u_seq.job_loss);
      end
    end
  end

endmodule
