// Runs the jobs of each closed sounding occasion, one subband at a time.
module cm_job_seq
  import cm_pkg::*;
#(
    parameter  int unsigned N_SUB   = SUBBAND_MAX,
    parameter  int unsigned N_ANT   = 64,
    localparam int unsigned TRACE_W = 55
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_enable,
    input logic ctl_all_soft_reset,

    // covariance store
    input  logic                            cov_seq_occ_valid,
    output logic                            seq_cov_occ_take,
    input  logic                            cov_seq_occ_bank,
    input  logic          [ ABS_SLOT_W-1:0] cov_seq_occ_abs_slot,
    input  cm_epoch_cfg_t                   cov_seq_occ_cfg,
    input  logic                            cov_seq_occ_cold,
    output logic                            seq_cov_avg_start,
    output logic                            seq_cov_avg_bank,
    output logic          [  SUBBAND_W-1:0] seq_cov_avg_subband,
    output logic          [            3:0] seq_cov_avg_k,
    output logic                            seq_cov_avg_release,
    input  logic                            cov_seq_avg_done,
    input  logic                            cov_seq_avg_restart,
    input  logic signed   [    TRACE_W-1:0] cov_seq_trace,
    input  logic          [SUBBAND_MAX-1:0] cov_seq_avg_clear,

    // timing
    input logic tim_seq_restart,

    // normalizer
    output logic                        seq_nrm_start,
    output logic        [SUBBAND_W-1:0] seq_nrm_subband,
    output logic signed [  TRACE_W-1:0] seq_nrm_trace,
    output logic        [          3:0] seq_nrm_sweeps,
    input  logic                        nrm_seq_done,
    input  logic signed [          6:0] nrm_seq_shift,
    input  logic                        nrm_seq_no_energy,

    // Jacobi array
    input logic jac_seq_done,

    // tracking transform
    output logic                 seq_trk_warm,
    output logic [SUBBAND_W-1:0] seq_trk_subband,
    output logic [          1:0] seq_trk_sweeps,
    output logic                 seq_trk_wb_start,
    input  logic                 trk_seq_wb_done,
    output logic [    N_ANT-1:0] seq_trk_mask,

    // weight store
    output logic                   seq_ws_job_valid,
    output logic [ ABS_SLOT_W-1:0] seq_ws_job_abs_slot,
    output logic [            2:0] seq_ws_job_d_delay,
    input  logic [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input  logic [SUBBAND_MAX-1:0] ws_seq_bank,
    output logic                   seq_ws_bank_wait,
    output logic                   seq_ws_set_valid,
    output logic [ ABS_SLOT_W-1:0] seq_ws_set_abs_slot,
    output logic [            2:0] seq_ws_set_d_delay,
    output logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    output logic [SUBBAND_MAX-1:0] seq_ws_set_keep,

    // selector
    output logic                            seq_sel_start,
    output logic        [    SUBBAND_W-1:0] seq_sel_subband,
    output logic                            seq_sel_bank,
    output logic        [              4:0] seq_sel_n_beam,
    output logic                            seq_sel_write,
    output logic        [   ABS_SLOT_W-1:0] seq_sel_abs_slot,
    output logic signed [              6:0] seq_sel_shift,
    output logic        [              3:0] seq_sel_sweeps,
    output logic                            seq_sel_no_energy,
    output logic                            seq_sel_restart,
    output logic                            seq_sel_warm,
    output logic        [  TRK_COUNT_W-1:0] seq_sel_count,
    output logic        [TRK_CAPTURE_W-1:0] seq_sel_capture_thr,
    input  logic                            sel_seq_done,
    input  logic                            sel_seq_loss,
    input  logic        [        N_ANT-1:0] sel_seq_mask,

    // control
    output logic seq_ctl_track_loss,
    output logic seq_ctl_quiet
);

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_START  = 3'd1,
    SEQ_AVG    = 3'd2,
    SEQ_LOAD   = 3'd3,
    SEQ_DECOMP = 3'd4,
    SEQ_BANK   = 3'd5,
    SEQ_SELECT = 3'd6,
    SEQ_WBACK  = 3'd7
  } seq_state_e;

  seq_state_e                     state;
  logic                           occ_bank;
  logic          [ABS_SLOT_W-1:0] occ_slot;
  cm_epoch_cfg_t                  occ_cfg;
  logic                           occ_cold;  // first occasion after a skip
  logic          [ SUBBAND_W-1:0] subband;
  logic          [ SUBBAND_W-1:0] last_subband;
  logic                           job_restart;
  logic                           job_no_energy;
  logic signed   [           6:0] job_shift;
  logic                           soft_reset_s1;
  logic                           job_warm;
  logic                           unused_cfg;

  assign unused_cfg = ^{occ_cfg.n_subband, occ_cfg.out_shift};

  // Subband count of the occasion, held to 1 to N_SUB
  always_comb begin
    if (cov_seq_occ_cfg.n_subband == '0) last_subband = '0;
    else if (32'(cov_seq_occ_cfg.n_subband) > N_SUB) last_subband = SUBBAND_W'(N_SUB - 1);
    else last_subband = SUBBAND_W'(cov_seq_occ_cfg.n_subband - 1'b1);
  end

  logic [SUBBAND_W-1:0] occ_last_subband;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) soft_reset_s1 <= 1'b0;
    else soft_reset_s1 <= ctl_all_soft_reset;
  end

  assign seq_ctl_quiet = ctl_all_soft_reset && soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= SEQ_IDLE;
      occ_bank          <= 1'b0;
      occ_slot          <= '0;
      occ_cfg           <= '0;
      occ_cold          <= 1'b0;
      occ_last_subband  <= '0;
      subband           <= '0;
      job_restart       <= 1'b0;
      job_no_energy     <= 1'b0;
      job_shift         <= '0;
      seq_cov_occ_take  <= 1'b0;
      seq_cov_avg_start <= 1'b0;
      seq_nrm_start     <= 1'b0;
      seq_nrm_trace     <= '0;
      seq_ws_job_valid  <= 1'b0;
      seq_ws_set_valid  <= 1'b0;
      seq_ws_set_mask   <= '0;
      seq_ws_set_keep   <= '0;
      seq_sel_start     <= 1'b0;
      seq_sel_bank      <= 1'b0;
      seq_sel_write     <= 1'b0;
      seq_trk_wb_start  <= 1'b0;
    end else begin
      seq_cov_occ_take  <= 1'b0;
      seq_cov_avg_start <= 1'b0;
      seq_nrm_start     <= 1'b0;
      seq_ws_job_valid  <= 1'b0;
      seq_ws_set_valid  <= 1'b0;
      seq_sel_start     <= 1'b0;
      seq_trk_wb_start  <= 1'b0;

      if (ctl_all_soft_reset) begin
        state <= SEQ_IDLE;
      end else begin
        case (state)
          SEQ_IDLE: begin
            if (cov_seq_occ_valid && ctl_all_enable && !seq_cov_occ_take) begin
              seq_cov_occ_take <= 1'b1;
              occ_bank         <= cov_seq_occ_bank;
              occ_slot         <= cov_seq_occ_abs_slot;
              occ_cfg          <= cov_seq_occ_cfg;
              occ_cold         <= cov_seq_occ_cold;
              occ_last_subband <= last_subband;
              subband          <= '0;
              seq_ws_set_mask  <= '0;
              seq_ws_set_keep  <= '0;
              state            <= SEQ_START;
            end
          end

          SEQ_START: begin
            seq_ws_job_valid  <= 1'b1;
            seq_cov_avg_start <= 1'b1;
            state             <= SEQ_AVG;
          end

          SEQ_AVG: begin
            if (cov_seq_avg_done) begin
              job_restart   <= cov_seq_avg_restart;
              seq_nrm_trace <= cov_seq_trace;
              seq_nrm_start <= 1'b1;
              state         <= SEQ_LOAD;
            end
          end

          SEQ_LOAD: begin
            if (nrm_seq_done) begin
              job_shift     <= nrm_seq_shift;
              job_no_energy <= nrm_seq_no_energy;
              state         <= SEQ_DECOMP;
            end
          end

          SEQ_DECOMP: begin
            if (jac_seq_done) state <= SEQ_BANK;
          end

          // A bank that is active or pending is never written, so the job waits here
          SEQ_BANK: begin
            if (job_no_energy || ws_seq_bank_free[subband]) begin
              seq_sel_start <= 1'b1;
              seq_sel_bank  <= ws_seq_bank[subband];
              seq_sel_write <= !job_no_energy;
              state         <= SEQ_SELECT;
            end
          end

          // The set record goes out before the write-back, so the activation keeps its cold-job timing
          SEQ_SELECT: begin
            if (sel_seq_done) begin
              seq_ws_set_mask[subband] <= 1'b1;
              seq_ws_set_keep[subband] <= job_no_energy;
              if (subband == occ_last_subband) seq_ws_set_valid <= 1'b1;
              if (!job_no_energy) begin
                seq_trk_wb_start <= 1'b1;
                state            <= SEQ_WBACK;
              end else if (subband == occ_last_subband) begin
                state <= SEQ_IDLE;
              end else begin
                subband <= subband + 1'b1;
                state   <= SEQ_START;
              end
            end
          end

          SEQ_WBACK: begin
            if (trk_seq_wb_done) begin
              if (subband == occ_last_subband) begin
                state <= SEQ_IDLE;
              end else begin
                subband <= subband + 1'b1;
                state   <= SEQ_START;
              end
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // V VALID RULE
  // ---------------------------------------------------------------------------
  localparam logic [TRK_REFRESH_W-1:0] COUNT_MAX = TRK_REFRESH_W'(256);

  logic [SUBBAND_MAX-1:0]                    vvalid;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] count;
  logic                                      clear_pending;
  logic [SUBBAND_MAX-1:0]                    vvalid_clear;
  logic                                      decision;
  logic                                      warm_now;
  logic                                      loss_now;
  logic                                      wb_end;

  // The decision is taken as the averaging pass ends, so every clear event of the pass gives a cold job
  assign decision = (state == SEQ_AVG) && cov_seq_avg_done && !ctl_all_soft_reset;
  assign loss_now = (state == SEQ_SELECT) && sel_seq_done && job_warm && sel_seq_loss && !ctl_all_soft_reset;
  assign wb_end   = (state == SEQ_WBACK) && trk_seq_wb_done && !ctl_all_soft_reset;

  always_comb begin
    for (int s = 0; s < SUBBAND_MAX; s++) begin
      vvalid_clear[s] = cov_seq_avg_clear[s] || tim_seq_restart;
      if (subband == SUBBAND_W'(s)) begin
        vvalid_clear[s] = vvalid_clear[s] || loss_now || (ctl_all_soft_reset && (state == SEQ_WBACK));
      end
    end
  end

  // A clear event in the decision cycle already makes the job cold
  assign warm_now = occ_cfg.track_en && !occ_cold && vvalid[subband] && !vvalid_clear[subband] &&
      !cov_seq_avg_restart && (count[subband] < occ_cfg.refresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vvalid             <= '0;
      count              <= '0;
      clear_pending      <= 1'b0;
      job_warm           <= 1'b0;
      seq_ctl_track_loss <= 1'b0;
    end else begin
      seq_ctl_track_loss <= loss_now;

      for (int s = 0; s < SUBBAND_MAX; s++) begin
        if (vvalid_clear[s]) vvalid[s] <= 1'b0;
        else if (wb_end && (subband == SUBBAND_W'(s))) vvalid[s] <= !clear_pending;
      end

      // Clear pending covers the running job from its decision to the end of its write-back
      if (decision) begin
        job_warm      <= warm_now;
        clear_pending <= 1'b0;
        if (warm_now && (count[subband] != COUNT_MAX)) count[subband] <= count[subband] + 1'b1;
      end else if (vvalid_clear[subband]) begin
        clear_pending <= 1'b1;
      end

      // Only a cold job that has written its V back restarts the count. A cold job with no energy or one
      // abandoned by a soft reset leaves it, so the next job is cold again.
      if (wb_end && !job_warm) count[subband] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // CAPTURE MASK
  // ---------------------------------------------------------------------------
  // The selector's mask is kept from its done and stored with the count by the end of the write-back, so the
  // stored pair changes only between jobs
  logic [      N_ANT-1:0]                  job_mask;
  logic [SUBBAND_MAX-1:0][      N_ANT-1:0] capture_mask;
  logic [SUBBAND_MAX-1:0][TRK_COUNT_W-1:0] capture_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_mask      <= '0;
      capture_mask  <= '0;
      capture_count <= '0;
    end else begin
      if ((state == SEQ_SELECT) && sel_seq_done && !ctl_all_soft_reset) job_mask <= sel_seq_mask;
      if (wb_end) begin
        capture_mask[subband]  <= job_mask;
        capture_count[subband] <= TRK_COUNT_W'(occ_cfg.n_beam);
      end
    end
  end

  // The set outputs are read in the cycle of the valid pulse, after the last mask update
  assign seq_cov_avg_bank    = occ_bank;
  assign seq_cov_avg_subband = subband;
  assign seq_cov_avg_k       = occ_cfg.k_forget;
  assign seq_cov_avg_release = (subband == occ_last_subband);
  assign seq_nrm_subband     = subband;
  assign seq_nrm_sweeps      = occ_cfg.sweeps;
  assign seq_ws_job_abs_slot = occ_slot;
  assign seq_ws_job_d_delay  = occ_cfg.d_delay;
  assign seq_ws_set_abs_slot = occ_slot;
  assign seq_ws_set_d_delay  = occ_cfg.d_delay;
  assign seq_ws_bank_wait    = (state == SEQ_BANK) && !job_no_energy;
  assign seq_sel_subband     = subband;
  assign seq_sel_n_beam      = occ_cfg.n_beam;
  assign seq_sel_abs_slot    = occ_slot;
  assign seq_sel_shift       = job_shift;
  assign seq_sel_sweeps      = job_warm ? 4'(occ_cfg.warm_sweeps) : occ_cfg.sweeps;
  assign seq_sel_no_energy   = job_no_energy;
  assign seq_sel_restart     = job_restart;
  assign seq_sel_warm        = job_warm;
  assign seq_sel_count       = capture_count[subband];
  assign seq_sel_capture_thr = occ_cfg.capture_thr;
  assign seq_trk_mask        = capture_mask[subband];
  assign seq_trk_warm        = job_warm && ((state == SEQ_LOAD) || (state == SEQ_DECOMP));
  assign seq_trk_subband     = subband;
  assign seq_trk_sweeps      = occ_cfg.warm_sweeps;

endmodule
