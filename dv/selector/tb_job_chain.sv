// Job chain of covariance store, sequencer, normalizer and selector around a stand-in Jacobi array.
module tb_job_chain;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;
  parameter int unsigned N_BEAM = 16;

  localparam int unsigned N_SUB = SUBBAND_MAX;
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 2 * MAC_ACC_W;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned WORDS = (ENTRIES + LANES - 1) / LANES;
  localparam int unsigned GROUPS = N_ANT / 8;
  localparam int unsigned BEATS = 4 * GROUPS * (GROUPS + 1);
  localparam int unsigned PERIOD = 2 + 20 + N_ANT / 8 + 3;
  localparam int unsigned JAC_CYCLES = 300;  // stand-in decomposition
  localparam int unsigned SORT_STAGES = $clog2(N_ANT) * ($clog2(N_ANT) + 1) / 2;
  localparam int unsigned JOB_CYCLES = WORDS + BEATS + 21 + SORT_STAGES + JAC_CYCLES + N_BEAM * PERIOD;
  localparam int unsigned GUARD = 64;
  localparam int unsigned TRK_CYCLES = N_ANT * N_ANT + N_ANT * (N_ANT + 8) / 2 + ((N_ANT == 64) ? 26 : 20);

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic ctl_all_enable;
  logic ctl_all_soft_reset;
  cm_static_cfg_t ctl_all_static;
  cm_epoch_t tim_all_ul_epoch_cur;
  cm_epoch_t tim_all_ul_epoch_next;
  logic tim_ws_ul_slot_start;
  logic [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot;
  logic tim_all_realign;
  logic mac_cov_drain_valid;
  logic cov_mac_drain_ready;
  logic [SUBBAND_W-1:0] mac_cov_drain_subband;
  logic [ABS_SLOT_W-1:0] mac_cov_drain_abs_slot;
  logic [11:0] mac_cov_drain_entry_base;
  logic [LANES-1:0][LANE_W-1:0] mac_cov_drain_entry;
  logic cov_seq_occ_valid;
  logic seq_cov_occ_take;
  logic cov_seq_occ_bank;
  logic [ABS_SLOT_W-1:0] cov_seq_occ_abs_slot;
  cm_epoch_cfg_t cov_seq_occ_cfg;
  logic cov_seq_occ_cold;
  logic seq_cov_avg_start;
  logic seq_cov_avg_bank;
  logic [SUBBAND_W-1:0] seq_cov_avg_subband;
  logic [3:0] seq_cov_avg_k;
  logic seq_cov_avg_release;
  logic cov_seq_avg_done;
  logic cov_seq_avg_restart;
  logic signed [54:0] cov_seq_trace;
  logic nrm_cov_rd_valid;
  logic [SUBBAND_W-1:0] nrm_cov_rd_subband;
  logic [7:0] nrm_cov_rd_word;
  logic [2*LANES-1:0][LANE_W-1:0] cov_nrm_rd_data;
  cm_alarm_t cov_ctl_alarm;
  logic cov_ctl_quiet;
  logic seq_nrm_start;
  logic [SUBBAND_W-1:0] seq_nrm_subband;
  logic signed [54:0] seq_nrm_trace;
  logic [3:0] seq_nrm_sweeps;
  logic nrm_jac_load_valid;
  cm_jac_load_t nrm_jac_load;
  logic nrm_jac_start;
  logic [3:0] nrm_jac_sweeps;
  logic nrm_seq_done;
  logic signed [6:0] nrm_seq_shift;
  logic nrm_seq_no_energy;
  logic nrm_ctl_quiet;
  logic jac_sel_done;
  logic [N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag;
  logic seq_ws_job_valid;
  logic [ABS_SLOT_W-1:0] seq_ws_job_abs_slot;
  logic [2:0] seq_ws_job_d_delay;
  logic [SUBBAND_MAX-1:0] ws_seq_bank_free;
  logic [SUBBAND_MAX-1:0] ws_seq_bank;
  logic seq_ws_set_valid;
  logic [ABS_SLOT_W-1:0] seq_ws_set_abs_slot;
  logic [2:0] seq_ws_set_d_delay;
  logic [SUBBAND_MAX-1:0] seq_ws_set_mask;
  logic [SUBBAND_MAX-1:0] seq_ws_set_keep;
  logic seq_ws_bank_wait;  // no weight store in this bench, so the wait is not observed
  logic seq_sel_start;
  logic [SUBBAND_W-1:0] seq_sel_subband;
  logic seq_sel_bank;
  logic [4:0] seq_sel_n_beam;
  logic seq_sel_write;
  logic [ABS_SLOT_W-1:0] seq_sel_abs_slot;
  logic signed [6:0] seq_sel_shift;
  logic [3:0] seq_sel_sweeps;
  logic seq_sel_no_energy;
  logic seq_sel_restart;
  logic sel_seq_done;
  logic seq_ctl_quiet;
  logic [SUBBAND_MAX-1:0] cov_seq_avg_clear;
  logic tim_seq_restart;
  logic seq_trk_warm;
  logic [SUBBAND_W-1:0] seq_trk_subband;
  logic [1:0] seq_trk_sweeps;
  logic [N_ANT-1:0] seq_trk_mask;
  logic seq_trk_wb_start;
  logic trk_seq_wb_done;
  logic signed [TRK_ENERGY_W-1:0] trk_sel_energy;
  logic seq_sel_warm;
  logic [TRK_COUNT_W-1:0] seq_sel_count;
  logic [TRK_CAPTURE_W-1:0] seq_sel_capture_thr;
  logic sel_seq_loss;
  logic [N_ANT-1:0] sel_seq_mask;
  logic seq_ctl_track_loss;
  logic [5:0] sel_eig_rd_col;
  cm_jac_cpx_t [N_ANT-1:0] eig_sel_col;
  logic sel_ws_wr_valid;
  logic [SUBBAND_W-1:0] sel_ws_wr_subband;
  logic sel_ws_wr_bank;
  logic [3:0] sel_ws_wr_beam;
  logic [N_ANT-1:0][CPX_W-1:0] sel_ws_wr_weights;
  logic sel_ctl_rpt_valid;
  logic ctl_sel_rpt_ready;
  cm_report_header_t sel_ctl_rpt_header;
  logic [N_ANT-1:0][JAC_A_W-1:0] sel_ctl_rpt_eigen;
  logic sel_ctl_quiet;

  cm_cov_store #(
      .N_ANT      (N_ANT),
      .CLOSE_GUARD(GUARD)
  ) u_cov (
      .*
  );

  cm_normalizer #(.N_ANT(N_ANT)) u_nrm (.*);

  cm_job_seq #(.N_ANT(N_ANT)) u_seq (
      .*,
      .jac_seq_done(jac_sel_done)
  );

  cm_subspace_sel #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM)
  ) u_sel (
      .*
  );

  // Reset falls before the first clock edge, so a random start state is cleared
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // STAND-IN TRANSFORM, JACOBI AND EIGENVECTOR ARRAYS
  // ---------------------------------------------------------------------------
  // The loaded matrix is kept, the diagonal is handed back unchanged and V stays the identity. With V the
  // identity the transform's A0 equals the loaded matrix exactly, so a warm job only delays the Jacobi
  // start by the transform's TRK_CYCLES, and E_prev is the loaded diagonal summed over the stored mask.
  // A V write-back takes N_ANT + 2 cycles.
  logic [JAC_A_W-1:0] loaded_re     [N_ANT][N_ANT];
  logic [JAC_A_W-1:0] loaded_im     [N_ANT][N_ANT];
  int                 beats_seen;
  int                 jac_countdown;
  int                 trk_countdown;
  int                 wb_countdown;
  logic [        5:0] column_s1;
  logic               jac_start;

  assign jac_start = !ctl_all_soft_reset && ((nrm_jac_start && !seq_trk_warm) || trk_countdown == 1);

  always @(posedge clk) begin
    jac_sel_done <= 1'b0;
    if (nrm_jac_load_valid) begin
      beats_seen <= beats_seen + 1;
      for (int lane = 0; lane < 8; lane++) begin
        int col;
        col = 8 * nrm_jac_load.col_group + lane;
        if (col >= nrm_jac_load.row) begin
          loaded_re[nrm_jac_load.row][col] <= nrm_jac_load.entry[lane].re;
          loaded_im[nrm_jac_load.row][col] <= nrm_jac_load.entry[lane].im;
        end
      end
    end
    if (ctl_all_soft_reset) trk_countdown <= 0;
    else if (nrm_jac_start && seq_trk_warm) trk_countdown <= TRK_CYCLES;
    else if (trk_countdown > 0) trk_countdown <= trk_countdown - 1;

    // E_prev of a warm job from its start, held until the next warm job
    if (jac_start && seq_trk_warm) begin
      logic signed [TRK_ENERGY_W-1:0] sum;
      sum = '0;
      for (int p = 0; p < N_ANT; p++) if (seq_trk_mask[p]) sum += TRK_ENERGY_W'($signed(loaded_re[p][p]));
      trk_sel_energy <= sum;
    end
    if (ctl_all_soft_reset) jac_countdown <= 0;
    else if (jac_start) begin
      jac_countdown <= JAC_CYCLES - 1;
    end else if (jac_countdown > 0) begin
      jac_countdown <= jac_countdown - 1;
      if (jac_countdown == 1) begin
        jac_sel_done <= 1'b1;
        for (int p = 0; p < N_ANT; p++) jac_sel_diag[p] <= loaded_re[p][p];
      end
    end
    trk_seq_wb_done <= 1'b0;
    if (ctl_all_soft_reset) wb_countdown <= 0;
    else if (seq_trk_wb_start) wb_countdown <= N_ANT + 2;
    else if (wb_countdown > 0) begin
      wb_countdown <= wb_countdown - 1;
      trk_seq_wb_done <= (wb_countdown == 1);
    end
    column_s1 <= sel_eig_rd_col;
    for (int r = 0; r < N_ANT; r++) begin
      eig_sel_col[r].re <= (32'(r) == 32'(column_s1)) ? 32'h4000_0000 : '0;
      eig_sel_col[r].im <= '0;
    end
  end

  // Restart commits, as a one-cycle pulse or in the cycle of the next averaging pass end or write-back end
  logic restart_pulse = 1'b0;
  logic restart_at_done = 1'b0;
  logic restart_at_wb_done = 1'b0;

  assign tim_seq_restart = restart_pulse || (restart_at_done && cov_seq_avg_done) ||
      (restart_at_wb_done && trk_seq_wb_done);

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  longint acc           [N_SUB] [ENTRIES][2];
  int     row_start     [N_ANT];
  int     errors;
  int     jobs_checked;
  int     start_cycle   [N_SUB];
  int     set_slot;
  logic   [SUBBAND_MAX-1:0] set_mask = 4'b1111;  // set record of the occasion
  logic   [SUBBAND_MAX-1:0] set_keep = 4'b1000;
  int     sets_seen;
  int     expected_jobs;

  // ---------------------------------------------------------------------------
  // TRACKING MODEL
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SUBBAND_W-1:0] subband;
    logic                 warm;
    logic                 loss;
    logic                 energy;
    logic [3:0]           sweeps;
    logic [4:0]           n_beam;
  } job_record_t;

  typedef struct packed {
    logic [ABS_SLOT_W-1:0]  slot;
    logic [SUBBAND_MAX-1:0] mask;
    logic [SUBBAND_MAX-1:0] keep;
  } set_record_t;

  typedef enum int {
    DECIDED_WARM,
    DECIDED_DISABLED,
    DECIDED_MARKED,
    DECIDED_AVG_RESTART,
    DECIDED_NO_V,
    DECIDED_REFRESH,
    DECISION_KINDS
  } decision_kind_e;

  typedef enum int {
    CLEARED_HW_RESET,
    CLEARED_AVG,
    CLEARED_WBACK_SOFT_RESET,
    CLEARED_RESTART,
    CLEARED_LOSS,
    CLEAR_KINDS
  } clear_kind_e;

  bit               track_mode;
  logic [N_SUB-1:0] model_vvalid = '0;
  int               model_count        [N_SUB];
  logic             model_pending = 1'b0;
  cm_epoch_cfg_t    model_cfg;  // of the occasion taken last
  bit               model_marked;  // the occasion taken last follows a skip
  bit               mark_pending;  // a skip since the last occasion sent
  bit               marked_slot        [int];
  bit               skip_seen;  // a skip whose marked occasion is not yet taken
  int               warm_after_skip;  // warm decisions between a skip and its marked occasion
  cm_epoch_cfg_t    job_cfg;  // of the decided job
  job_record_t      model_job;
  logic [SUBBAND_W-1:0] pass_subband;
  bit               job_running;  // from the decision to the end of the write-back or a drop
  bit               job_open;  // from the decision to the next one, for the alarm
  bit               loss_pulsed;
  bit               beats_started;
  bit               jacobi_started;
  bit               in_wback;
  bit               wb_seen;
  bit               report_pushed;
  bit               report_offered;
  int               beams_written;
  int               wb_due;
  job_record_t      report_queue       [$];
  set_record_t      set_plan           [$];
  int               decision_count     [DECISION_KINDS];
  int               clear_count        [CLEAR_KINDS];
  int               lowered_refresh;  // decisions with the count above REFRESH
  int               decision_cycle_clears;
  int               wb_end_clears;  // clear events in the cycle of a write-back end
  int               pending_clears;  // events between a decision and its write-back end
  int               warm_no_energy;
  int               loss_alarms;
  int               hold_checks;
  int               wb_checks;
  int               header_checks;

  // Stored capture mask and count of each subband, taken at the end of a write-back
  logic [N_ANT-1:0] model_mask         [N_SUB];
  int               model_m            [N_SUB];
  logic [N_ANT-1:0] job_mask;  // beams 0 to L-1 of the running job
  bit               select_open;
  int               loss_cycle;
  int               alarm_delay;
  int               capture_checks;
  int               capture_kept;
  int               capture_lost;
  int               beam_up_kept;  // warm jobs with L above the stored count, no loss
  int               beam_down_kept;
  int               beam_down_lost;
  int               zero_threshold_warm;
  int               mask_checks;
  bit               mask_window_closed;

  // Loaded diagonal in the selector's order: larger value first, lower position first among equals
  function automatic void diagonal_order(output int order[N_ANT]);
    bit used[N_ANT];
    for (int p = 0; p < N_ANT; p++) used[p] = 1'b0;
    for (int k = 0; k < N_ANT; k++) begin
      int best;
      best = -1;
      for (int p = 0; p < N_ANT; p++) begin
        if (!used[p] && (best < 0 || $signed(loaded_re[p][p]) > $signed(loaded_re[best][best]))) best = p;
      end
      order[k]   = best;
      used[best] = 1'b1;
    end
  endfunction

  // Capture test of the running job, from the model's stored mask and count
  function automatic bit capture_loss(int s, int order[N_ANT], output longint e_prev, output longint e_best);
    e_prev = 0;
    e_best = 0;
    for (int p = 0; p < N_ANT; p++) if (model_mask[s][p]) e_prev += longint'($signed(loaded_re[p][p]));
    for (int k = 0; k < model_m[s] && k < N_ANT; k++) e_best += longint'($signed(loaded_re[order[k]][order[k]]));
    return e_prev * 256 < e_best * longint'(job_cfg.capture_thr);
  endfunction

  task automatic model_error(string text);
    if (errors < 20) $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // Every decided job must have given its alarm by the time the next one is decided
  task automatic close_job();
    if (job_open && model_job.loss && !loss_pulsed) model_error($sformatf("no track_loss alarm for subband %0d",
                                                                          model_job.subband));
    job_open = 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (|model_vvalid) clear_count[CLEARED_HW_RESET]++;
      close_job();
      model_vvalid = '0;
      for (int s = 0; s < N_SUB; s++) model_count[s] = 0;
      for (int s = 0; s < N_SUB; s++) begin
        model_mask[s] = '0;
        model_m[s] = 0;
      end
      select_open = 1'b0;
      model_pending = 1'b0;
      mark_pending = 1'b0;
      job_running = 1'b0;
      in_wback = 1'b0;
    end else begin
      logic [N_SUB-1:0] events;
      logic loss_now;
      int s;
      s = int'(model_job.subband);

      if (seq_cov_occ_take) begin
        model_cfg = cov_seq_occ_cfg;
        model_marked = marked_slot.exists(int'(cov_seq_occ_abs_slot));
        if (model_marked) skip_seen = 1'b0;
      end

      // A skip marks the next occasion that opens, and a soft reset drops a pending mark
      if (cov_ctl_alarm.no_bank) begin
        mark_pending = 1'b1;
        skip_seen = 1'b1;
      end
      if (ctl_all_soft_reset) mark_pending = 1'b0;
      if (seq_cov_avg_start) pass_subband = seq_cov_avg_subband;

      // Capture test at the selector's done
      loss_now = 1'b0;
      if (sel_seq_done && job_running) begin
        int     order[N_ANT];
        longint e_prev;
        longint e_best;
        bit     lost;
        diagonal_order(order);
        job_mask = '0;
        for (int k = 0; k < int'(model_job.n_beam) && k < N_ANT; k++) job_mask[order[k]] = 1'b1;
        if (model_job.energy && sel_seq_mask !== job_mask)
          model_error($sformatf("subband %0d: selector mask %h, expected %h", s, sel_seq_mask, job_mask));
        lost = 1'b0;
        if (model_job.warm && model_job.energy) begin
          lost = capture_loss(s, order, e_prev, e_best);
          capture_checks++;
          if (lost) capture_lost++;
          else capture_kept++;
          if (int'(model_job.n_beam) > model_m[s] && !lost) beam_up_kept++;
          if (int'(model_job.n_beam) < model_m[s] && !lost) beam_down_kept++;
          if (int'(model_job.n_beam) < model_m[s] && lost) beam_down_lost++;
          if (job_cfg.capture_thr == 0) zero_threshold_warm++;
          $display("subband %0d warm: E_prev %0d, E_best %0d of %0d values, threshold %0d, L %0d, loss %b", s, e_prev,
                   e_best, model_m[s], job_cfg.capture_thr, model_job.n_beam, lost);
        end
        if (sel_seq_loss !== lost)
          model_error($sformatf("subband %0d: sel_seq_loss %b, expected %b", s, sel_seq_loss, lost));
        loss_now = lost;
        if (lost) loss_cycle = cycle;
        if (lost && report_pushed && report_queue.size() > 0) begin
          job_record_t last;
          last = report_queue[report_queue.size()-1];
          last.loss = 1'b1;
          report_queue[report_queue.size()-1] = last;
        end
      end
      if (loss_now) model_job.loss = 1'b1;

      // Clear events seen in this cycle
      events = cov_seq_avg_clear[N_SUB-1:0];
      if (tim_seq_restart) events = '1;
      if ((ctl_all_soft_reset && in_wback) || loss_now) events[s] = 1'b1;
      if (|(cov_seq_avg_clear[N_SUB-1:0] & model_vvalid)) clear_count[CLEARED_AVG]++;
      if (ctl_all_soft_reset && in_wback && model_vvalid[s]) clear_count[CLEARED_WBACK_SOFT_RESET]++;
      if (tim_seq_restart && |model_vvalid) clear_count[CLEARED_RESTART]++;
      if (loss_now && model_vvalid[s]) clear_count[CLEARED_LOSS]++;

      // Decision at the end of the averaging pass
      if (cov_seq_avg_done && !ctl_all_soft_reset) begin
        decision_kind_e kind;
        logic no_v;
        close_job();
        s = int'(pass_subband);
        no_v = !model_vvalid[s] || events[s];
        if (!model_cfg.track_en) kind = DECIDED_DISABLED;
        else if (model_marked) kind = DECIDED_MARKED;
        else if (cov_seq_avg_restart) kind = DECIDED_AVG_RESTART;
        else if (no_v) kind = DECIDED_NO_V;
        else if (model_count[s] >= int'(model_cfg.refresh)) kind = DECIDED_REFRESH;
        else kind = DECIDED_WARM;
        decision_count[kind]++;
        if (kind == DECIDED_REFRESH && model_count[s] > int'(model_cfg.refresh)) lowered_refresh++;
        if (events[s] && model_vvalid[s]) decision_cycle_clears++;
        if (kind == DECIDED_WARM) model_count[s]++;
        if (kind == DECIDED_WARM && skip_seen) warm_after_skip++;
        if (kind == DECIDED_WARM && cov_seq_trace == 0) warm_no_energy++;
        model_pending = 1'b0;
        model_job.subband = SUBBAND_W'(s);
        model_job.warm = (kind == DECIDED_WARM);
        model_job.loss = 1'b0;
        model_job.energy = (cov_seq_trace != 0);
        model_job.sweeps = model_job.warm ? 4'(model_cfg.warm_sweeps) : model_cfg.sweeps;
        model_job.n_beam = model_cfg.n_beam;
        mask_window_closed = 1'b0;
        select_open = 1'b0;
        job_cfg = model_cfg;
        job_running = 1'b1;
        job_open = 1'b1;
        loss_pulsed = 1'b0;
        beats_started = 1'b0;
        jacobi_started = 1'b0;
        in_wback = 1'b0;
        wb_seen = 1'b0;
        report_pushed = 1'b0;
        report_offered = 1'b0;
        beams_written = 0;
        wb_due = -1;
      end else if (job_running && events[s]) begin
        if (!model_pending) pending_clears++;
        model_pending = 1'b1;
      end

      // Decision outputs, held from the first beat to the Jacobi start
      if (job_running && !jacobi_started && (beats_started || nrm_jac_load_valid)) begin
        beats_started = 1'b1;
        hold_checks++;
        if (seq_trk_warm != model_job.warm || seq_trk_subband != model_job.subband ||
            seq_trk_sweeps != job_cfg.warm_sweeps)
          model_error($sformatf("subband %0d: seq_trk warm %b subband %0d sweeps %0d, expected %b %0d %0d",
                                model_job.subband, seq_trk_warm, seq_trk_subband, seq_trk_sweeps,
                                model_job.warm, model_job.subband, job_cfg.warm_sweeps));
      end

      // The stored mask of the job's subband holds for the whole job and its write-back. A job without energy
      // ends with the selector's done, and the next one may start its averaging pass before its decision.
      if (job_running && !mask_window_closed && seq_trk_mask !== model_mask[s]) begin
        model_error($sformatf("subband %0d: seq_trk_mask %h, expected %h", s, seq_trk_mask, model_mask[s]));
      end
      if (job_running && !mask_window_closed) mask_checks++;
      if (sel_seq_done && job_running && !model_job.energy) mask_window_closed = 1'b1;
      if (job_running && jac_start) jacobi_started = 1'b1;

      // Report fields with the selector start, and the capture inputs held until the done
      if (seq_sel_start && job_running) begin
        if (!beats_started || !jacobi_started) model_error("selector start before the Jacobi start");
        if (seq_sel_warm != model_job.warm || seq_sel_sweeps != model_job.sweeps)
          model_error($sformatf("subband %0d: seq_sel warm %b sweeps %0d, expected %b %0d", model_job.subband,
                                seq_sel_warm, seq_sel_sweeps, model_job.warm, model_job.sweeps));
        report_queue.push_back(model_job);
        report_pushed = 1'b1;
        select_open = 1'b1;
      end
      if (select_open && job_running) begin
        if (seq_sel_capture_thr != job_cfg.capture_thr)
          model_error($sformatf("subband %0d: capture threshold %0d, expected %0d", s, seq_sel_capture_thr,
                                job_cfg.capture_thr));
        if (int'(seq_sel_count) != model_m[s])
          model_error($sformatf("subband %0d: stored count %0d, expected %0d", s, seq_sel_count, model_m[s]));
      end
      if (sel_seq_done) select_open = 1'b0;
      if (sel_seq_done && job_running) report_offered = 1'b1;

      // The alarm follows the selector's done by one cycle
      if (seq_ctl_track_loss) begin
        loss_alarms++;
        if (!job_open || !model_job.loss || loss_pulsed) model_error("unexpected track_loss alarm");
        else if (cycle - loss_cycle != 1) model_error($sformatf("track_loss alarm %0d cycles after the done",
                                                                cycle - loss_cycle));
        else alarm_delay = cycle - loss_cycle;
        loss_pulsed = 1'b1;
      end

      // Write-back two cycles after the last weight write of a job with energy. Beams from L on are written as
      // zeros, so the last write is always beam N_BEAM - 1.
      if (sel_ws_wr_valid && job_running) begin
        beams_written++;
        if (beams_written == N_BEAM) wb_due = cycle + 2;
      end
      if (seq_trk_wb_start) begin
        wb_checks++;
        if (!job_running || !model_job.energy || wb_seen) model_error("unexpected seq_trk_wb_start");
        else if (cycle != wb_due) model_error($sformatf("seq_trk_wb_start %0d cycles after the last weight write",
                                                        cycle - wb_due + 2));
        in_wback = 1'b1;
        wb_seen = 1'b1;
      end else if (job_running && cycle == wb_due && !ctl_all_soft_reset) begin
        model_error($sformatf("subband %0d: no seq_trk_wb_start", model_job.subband));
      end
      if (in_wback && seq_trk_subband != model_job.subband)
        model_error($sformatf("seq_trk_subband %0d in the write-back of subband %0d", seq_trk_subband,
                              model_job.subband));
      if (trk_seq_wb_done && in_wback && !ctl_all_soft_reset) begin
        if (events[s]) wb_end_clears++;
        model_vvalid[s] = !model_job.loss && !model_pending;
        if (!model_job.warm) model_count[s] = 0;
        model_mask[s] = job_mask;
        model_m[s] = int'(model_job.n_beam);
        in_wback = 1'b0;
        job_running = 1'b0;
      end

      // A record not yet offered is dropped with the job
      if (ctl_all_soft_reset) begin
        if (job_running && report_pushed && !report_offered) void'(report_queue.pop_back());
        job_running = 1'b0;
        in_wback = 1'b0;
        select_open = 1'b0;
      end

      // A clear event wins over the write-back end
      model_vvalid &= ~events;
    end
  end

  // Accumulation starts from zero in every occasion, and k = 0 from slot 12 on keeps AVG equal to it
  task automatic occasion(int unsigned slot);
    for (int s = 0; s < N_SUB; s++) for (int e = 0; e < ENTRIES; e++) acc[s][e] = '{0, 0};
    for (int symbol = 0; symbol < 2; symbol++) begin
      for (int s = 0; s < 3; s++) send_run(slot, s);
    end
    tim_ws_ul_slot_start = 1'b1;
    tim_ws_ul_abs_slot   = 16'(slot + 1);
    @(negedge clk);
    tim_ws_ul_slot_start = 1'b0;
  endtask

  function automatic logic [31:0] scale(longint x, int shift);
    logic signed [127:0] wide;
    wide = x;
    if (shift >= 0) wide = wide <<< shift;
    else wide = (wide + (128'sd1 <<< (-shift - 1))) >>> (-shift);
    return wide[31:0];
  endfunction

  always @(posedge clk) begin
    if (seq_cov_avg_start) start_cycle[seq_cov_avg_subband] <= cycle;
  end

  // Each job: the loaded matrix, the report and the beams written
  task automatic check_job(int subband, bit bank_wait, int slot, bit restart);
    longint                        trace;
    int                            exponent;
    int                            order      [ N_ANT];
    bit                            used       [ N_ANT];
    int                            writes;
    int                            last_write;
    logic   [N_ANT-1:0][CPX_W-1:0] written    [N_BEAM];
    job_record_t                   record;
    int                            job_cycles;
    writes = 0;
    last_write = 0;
    trace = 0;
    for (int r = 0; r < N_ANT; r++) trace += acc[subband][row_start[r]][0];
    exponent = 0;
    for (int b = 0; b < 64; b++) if (trace[b]) exponent = b;

    while (!sel_ctl_rpt_valid) begin
      if (sel_ws_wr_valid) begin
        if (sel_ws_wr_subband != SUBBAND_W'(subband) || trace == 0 || !ws_seq_bank_free[subband] ||
            sel_ws_wr_bank != ws_seq_bank[subband]) begin
          $error("subband %0d: unexpected write to subband %0d bank %0d", subband, sel_ws_wr_subband, sel_ws_wr_bank);
          errors++;
        end
        if (32'(sel_ws_wr_beam) < N_BEAM) written[sel_ws_wr_beam] = sel_ws_wr_weights;
        writes++;
        last_write = cycle;
      end
      @(negedge clk);
    end

    // The record shows from the done, which the model takes on the next clock edge
    @(negedge clk);

    // Tracking fields of the header against the model's record of the job
    if (report_queue.size() == 0) begin
      $error("subband %0d: report without a selector start", subband);
      errors++;
      record = '0;
    end else begin
      record = report_queue.pop_front();
    end
    header_checks++;
    if (record.subband != SUBBAND_W'(subband) || sel_ctl_rpt_header.warm != record.warm ||
        sel_ctl_rpt_header.track_loss != record.loss || sel_ctl_rpt_header.sweeps != record.sweeps) begin
      $error("subband %0d: header warm %b track_loss %b sweeps %0d, expected %b %b %0d", subband,
             sel_ctl_rpt_header.warm, sel_ctl_rpt_header.track_loss, sel_ctl_rpt_header.sweeps, record.warm,
             record.loss, record.sweeps);
      errors++;
    end
    job_cycles = JOB_CYCLES + (record.warm ? TRK_CYCLES : 0);

    // Loaded matrix against the independently scaled accumulation
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = r; c < N_ANT; c++) begin
        logic [31:0] want_re;
        logic [31:0] want_im;
        want_re = (trace == 0) ? '0 : scale(acc[subband][row_start[r]+c-r][0], 29 - exponent);
        want_im = (trace == 0 || c == r) ? '0 : scale(acc[subband][row_start[r]+c-r][1], 29 - exponent);
        if (loaded_re[r][c] != want_re || loaded_im[r][c] != want_im) begin
          if (errors < 10) $error("subband %0d: loaded (%0d,%0d) wrong", subband, r, c);
          errors++;
        end
      end
    end

    // Sorted report
    for (int p = 0; p < N_ANT; p++) used[p] = 1'b0;
    for (int k = 0; k < N_ANT; k++) begin
      int best;
      best = -1;
      for (int p = 0; p < N_ANT; p++) begin
        if (!used[p] && (best < 0 || $signed(loaded_re[p][p]) > $signed(loaded_re[best][best]))) best = p;
      end
      order[k]   = best;
      used[best] = 1'b1;
      if (sel_ctl_rpt_eigen[k] != loaded_re[best][best]) begin
        $error("subband %0d: report eigenvalue %0d wrong", subband, k);
        errors++;
      end
    end
    // With V the identity, beam b is the unit vector of antenna order[b], and the beams from L on are zero
    for (int b = 0; b < N_BEAM && trace != 0; b++) begin
      for (int a = 0; a < N_ANT; a++) begin
        if (written[b][a] != ((a == order[b] && b < int'(record.n_beam)) ? 32'h0000_7fff : 32'h0)) begin
          $error("subband %0d: beam %0d antenna %0d weight %h", subband, b, a, written[b][a]);
          errors++;
        end
      end
    end
    if (sel_ctl_rpt_header.exponent != 8'(29 - exponent) || sel_ctl_rpt_header.no_energy != (trace == 0) ||
        sel_ctl_rpt_header.subband != SUBBAND_W'(subband) || sel_ctl_rpt_header.abs_slot != 16'(slot) ||
        sel_ctl_rpt_header.avg_replaced != restart) begin
      $error("subband %0d: report header wrong", subband);
      errors++;
    end

    // Take the record, as the report writer does after its burst
    ctl_sel_rpt_ready = 1'b1;
    @(negedge clk);
    ctl_sel_rpt_ready = 1'b0;
    if (writes != ((trace == 0) ? 0 : N_BEAM)) begin
      $error("subband %0d: %0d beam writes", subband, writes);
      errors++;
    end
    if (trace != 0 && !bank_wait && last_write - start_cycle[subband] != job_cycles) begin
      $error("subband %0d: job took %0d cycles, expected %0d", subband, last_write - start_cycle[subband], job_cycles);
      errors++;
    end
    if (trace != 0 && !bank_wait) $display("job cycles %0d", last_write - start_cycle[subband]);
    jobs_checked++;
    @(negedge clk);
  endtask

  // The set record of an occasion follows its last report within a few cycles
  task automatic wait_sets(int count);
    repeat (50) @(negedge clk);
    if (sets_seen != count) begin
      $error("%0d sets seen, expected %0d", sets_seen, count);
      errors++;
    end
  endtask

  // DOMINANT SUBSPACE OF THE TRACKING RUN
  // The diagonal of a subband is large on a set of DOMINANT positions, each within 2% of the others, and small
  // elsewhere. The set holds more positions than N_BEAM, so that the stored mask of any beam count stays inside
  // it and captures nearly all of E_best. Replacing the channel moves the set by N_ANT / 2, which takes it
  // clear of the old mask.
  localparam int unsigned DOMINANT = N_BEAM + N_BEAM / 4 + 1;

  int dominant_first[N_SUB];  // first position of the set, or -1 for the random diagonal

  function automatic logic [N_ANT-1:0] dominant_set(int first);
    logic [N_ANT-1:0] set;
    set = '0;
    for (int k = 0; k < int'(DOMINANT); k++) set[(first+k)%N_ANT] = 1'b1;
    return set;
  endfunction

  task automatic send_run(int unsigned slot, int unsigned subband);
    for (int unsigned word = 0; word < WORDS; word++) begin
      mac_cov_drain_valid      = 1'b1;
      mac_cov_drain_subband    = SUBBAND_W'(subband);
      mac_cov_drain_abs_slot   = 16'(slot);
      mac_cov_drain_entry_base = 12'(word * LANES);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned e;
        longint re;
        longint im;
        bit on_diagonal;
        int diagonal_row;
        e = word * LANES + lane;
        diagonal_row = -1;
        for (int r = 0; r < N_ANT; r++) if (row_start[r] == e) diagonal_row = r;
        on_diagonal = diagonal_row >= 0;
        re = 0;
        im = 0;
        if (e < ENTRIES) begin
          re = longint'($urandom) << ($urandom % 8);
          if (on_diagonal && dominant_first[subband] >= 0) begin
            re = dominant_set(dominant_first[subband])[diagonal_row] ?
                (longint'(1) <<< 38) + (longint'($urandom % (1 << 30)) <<< 2) : longint'($urandom % (1 << 30));
          end
          if (!on_diagonal) re = re / 4 - longint'($urandom);
          im = on_diagonal ? 0 : longint'($urandom) - longint'($urandom);
          acc[subband][e][0] += re;
          acc[subband][e][1] += im;
        end
        mac_cov_drain_entry[lane] = {im[MAC_ACC_W-1:0], re[MAC_ACC_W-1:0]};
      end
      while (!cov_mac_drain_ready) @(negedge clk);
      @(negedge clk);
      mac_cov_drain_valid = 1'b0;
    end
  endtask


  // ---------------------------------------------------------------------------
  // TRACKING RUN
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ACT_NONE,
    ACT_RESTART_AFTER_START,  // restart commit after the decision of subband 0
    ACT_RESTART_AT_DONE,  // restart commit in the decision cycle of subband 0
    ACT_RESTART_AT_WB_DONE,  // restart commit in the cycle of the first write-back end
    ACT_RESET_WBACK,  // soft reset in the first write-back
    ACT_RESET_AVG,  // soft reset in the averaging pass of subband 1
    ACT_RESET_AFTER_DONE,  // soft reset between the first Jacobi done and its write-back
    ACT_DISABLE_WBACK,  // disable in the first write-back
    ACT_DISABLE_AVG,  // disable in the averaging pass of subband 1
    ACT_HW_RESET  // hardware reset before the occasion
  } action_e;

  typedef struct packed {
    logic                     track_en;
    logic [TRK_REFRESH_W-1:0] refresh;
    logic [1:0]               sweeps;
    logic [TRK_CAPTURE_W-1:0] threshold;
    logic [4:0]               n_beam;
    logic [2:0]               subbands;
    logic [SUBBAND_MAX-1:0]   energy;
    logic [SUBBAND_MAX-1:0]   replace;  // the channel of these subbands is replaced by an unrelated one
    logic [SUBBAND_MAX-1:0]   check;  // reports taken and checked
    logic                     gives_set;
    logic                     defer;  // checked after the next occasion that is not deferred
    action_e                  action;
  } step_t;

  typedef struct packed {
    logic [ABS_SLOT_W-1:0]  slot;
    logic [SUBBAND_MAX-1:0] check;
  } held_t;

  step_t            plan             [$];
  action_e          armed = ACT_NONE;
  int               track_slot;
  bit               avg_valid        [N_SUB];
  longint           acc_held         [3][N_SUB][ENTRIES][2];
  held_t            held             [3];
  int               track_jobs;
  int               disables;

  function automatic void add_step(bit track_en, int refresh, int sweeps, int threshold, int subbands,
                                   logic [3:0] energy, logic [3:0] replace = 4'b0000, logic [3:0] check = 4'b1111,
                                   bit gives_set = 1'b1, bit defer = 1'b0, action_e action = ACT_NONE,
                                   int n_beam = N_BEAM);
    step_t step;
    step.track_en = track_en;
    step.refresh = TRK_REFRESH_W'(refresh);
    step.sweeps = 2'(sweeps);
    step.threshold = TRK_CAPTURE_W'(threshold);
    step.n_beam = 5'(n_beam);
    step.subbands = 3'(subbands);
    step.energy = energy;
    step.replace = replace;
    step.check = check & SUBBAND_MAX'((1 << subbands) - 1);
    step.gives_set = gives_set;
    step.defer = defer;
    step.action = action;
    plan.push_back(step);
  endfunction

  function automatic void make_plan();
    // Cold with tracking off, then warm to the refresh count, with subband 0 replaced
    add_step(1'b0, 2, 2, 224, 2, 4'b0011);
    add_step(1'b1, 2, 2, 224, 2, 4'b0011);
    add_step(1'b1, 2, 2, 224, 2, 4'b0011, 4'b0001);
    add_step(1'b1, 2, 2, 224, 2, 4'b0011);

    // REFRESH lowered below the count
    add_step(1'b1, 4, 1, 200, 2, 4'b0011);
    add_step(1'b1, 4, 1, 200, 2, 4'b0011);
    add_step(1'b1, 1, 1, 200, 2, 4'b0011);

    // Restart after the decision of subband 0, then in its decision cycle
    add_step(1'b1, 1, 3, 224, 2, 4'b0011, .action(ACT_RESTART_AFTER_START));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .action(ACT_RESTART_AT_DONE));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .action(ACT_RESTART_AT_WB_DONE));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);

    // The third of three occasions finds no bank, and the next one opened is marked and cold
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .defer(1'b1));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .defer(1'b1));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .check(4'b0000), .gives_set(1'b0));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);

    // Soft reset in the write-back of a warm job, then in an averaging pass
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .check(4'b0001), .gives_set(1'b0), .action(ACT_RESET_WBACK));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .check(4'b0001), .gives_set(1'b0), .action(ACT_RESET_AVG));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);

    // The same places for a disable, which flushes as a soft reset does and then holds the block idle
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .check(4'b0001), .gives_set(1'b0), .action(ACT_DISABLE_WBACK));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, .check(4'b0001), .gives_set(1'b0), .action(ACT_DISABLE_AVG));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);

    // Hardware reset with V valid set, then a warm job of a subband without energy
    add_step(1'b1, 4, 2, 224, 3, 4'b0111, .action(ACT_HW_RESET));
    add_step(1'b1, 4, 2, 224, 3, 4'b0011);
    add_step(1'b1, 4, 2, 224, 3, 4'b0111);

    // A soft reset in the selection of a job whose channel was replaced comes before its capture test, so V
    // valid stays set and the next job flags the loss
    add_step(1'b1, 4, 2, 224, 2, 4'b0011, 4'b0001, 4'b0000, 1'b0, .action(ACT_RESET_AFTER_DONE));
    add_step(1'b1, 4, 2, 224, 2, 4'b0011);

    // A cold job abandoned in its write-back keeps the count. Its set completed with its last weight write.
    add_step(1'b1, 2, 1, 224, 1, 4'b0001, .action(ACT_RESET_WBACK));
    add_step(1'b1, 2, 1, 224, 1, 4'b0001);
    add_step(1'b1, 2, 1, 224, 1, 4'b0001);

    // Tracking off with V valid set, then on again with subband 1 replaced
    add_step(1'b0, 2, 2, 224, 2, 4'b0011);
    add_step(1'b1, 2, 2, 224, 2, 4'b0011, 4'b0010);
    add_step(1'b1, 2, 2, 224, 2, 4'b0011);

    // Beam count raised and lowered between warm jobs on a stationary channel, then lowered with subband 0
    // replaced, and a replacement that a threshold of 0 does not flag
    add_step(1'b1, 8, 1, 224, 2, 4'b0011, .n_beam(N_BEAM / 4));
    add_step(1'b1, 8, 1, 224, 2, 4'b0011, .n_beam(N_BEAM));
    add_step(1'b1, 8, 1, 224, 2, 4'b0011, .n_beam(N_BEAM / 4));
    add_step(1'b1, 8, 1, 224, 2, 4'b0011, .n_beam(N_BEAM));
    add_step(1'b1, 8, 1, 224, 2, 4'b0011, 4'b0001, .n_beam(N_BEAM / 4));
    add_step(1'b1, 8, 1, 224, 2, 4'b0011, .n_beam(N_BEAM / 2));
    add_step(1'b1, 8, 1, 0, 2, 4'b0011, 4'b0010, .n_beam(N_BEAM / 2));
    add_step(1'b1, 8, 1, 255, 2, 4'b0011, .n_beam(N_BEAM / 2));
  endfunction

  // Codes of the sequencer's states. The coverage build stops with an internal error on a reference to the enum
  // item through the hierarchy, so the codes are compared instead.
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_DECOMP = 3'd4;
  localparam logic [2:0] STATE_BANK = 3'd5;

  function automatic bit seq_idle();
    return u_seq.state == STATE_IDLE;
  endfunction

  task automatic soft_reset_pulse();
    ctl_all_soft_reset = 1'b1;
    repeat (3) @(negedge clk);
    if (!seq_ctl_quiet || !cov_ctl_quiet || !nrm_ctl_quiet || !sel_ctl_quiet) begin
      $error("units not quiet in soft reset");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
    repeat (20) @(negedge clk);
    if (!seq_idle()) begin
      $error("work left after soft reset");
      errors++;
    end
  endtask

  // The enable fell in the first cycle of the soft reset. While the block stays disabled no job may start.
  task automatic stay_disabled();
    repeat (400) begin
      if (!seq_idle() || seq_cov_occ_take || seq_cov_avg_start || seq_nrm_start ||
          seq_sel_start || seq_trk_wb_start) begin
        $error("job work while disabled");
        errors++;
      end
      @(negedge clk);
    end
    ctl_all_enable = 1'b1;
    disables++;
  endtask

  // A commit with RESTART set, whose epoch carries the bit until the next commit
  task automatic commit_restart();
    restart_pulse = 1'b1;
    tim_all_ul_epoch_next.cfg.restart = 1'b1;
    tim_all_ul_epoch_cur = tim_all_ul_epoch_next;
    @(negedge clk);
    restart_pulse = 1'b0;
  endtask

  // The armed action runs beside the occasion
  initial begin
    forever begin
      wait (armed != ACT_NONE);
      case (armed)
        ACT_RESTART_AFTER_START: begin
          @(posedge clk iff nrm_jac_start);
          @(negedge clk);
          commit_restart();
        end
        ACT_RESTART_AT_DONE: begin
          restart_at_done = 1'b1;
          @(posedge clk iff cov_seq_avg_done);
          @(negedge clk);
          restart_at_done = 1'b0;
        end
        ACT_RESTART_AT_WB_DONE: begin
          restart_at_wb_done = 1'b1;
          @(posedge clk iff trk_seq_wb_done);
          @(negedge clk);
          restart_at_wb_done = 1'b0;
        end
        ACT_RESET_WBACK, ACT_RESET_AVG, ACT_RESET_AFTER_DONE, ACT_DISABLE_WBACK, ACT_DISABLE_AVG: begin
          if (armed == ACT_RESET_WBACK || armed == ACT_DISABLE_WBACK) begin
            @(posedge clk iff seq_trk_wb_start);
            repeat (N_ANT / 2) @(negedge clk);
          end else if (armed == ACT_RESET_AVG || armed == ACT_DISABLE_AVG) begin
            @(posedge clk iff (seq_cov_avg_start && seq_cov_avg_subband == SUBBAND_W'(1)));
            repeat (3) @(negedge clk);
            avg_valid[1] = 1'b0;
          end else begin
            @(posedge clk iff jac_sel_done);
            repeat (20) @(negedge clk);
          end
          if (armed == ACT_DISABLE_WBACK || armed == ACT_DISABLE_AVG) ctl_all_enable = 1'b0;
          soft_reset_pulse();
          if (!ctl_all_enable) stay_disabled();
        end
        default: ;
      endcase
      armed = ACT_NONE;
    end
  end

  // Sends the next occasion, with energy in the subbands of the mask. Both epochs carry the step's
  // settings, so the occasion captures them when it opens.
  task automatic track_send(step_t step);
    logic [SUBBAND_MAX-1:0] mask;
    mask = SUBBAND_MAX'((1 << step.subbands) - 1);
    tim_all_ul_epoch_next.cfg.n_subband = step.subbands;
    tim_all_ul_epoch_next.cfg.track_en = step.track_en;
    tim_all_ul_epoch_next.cfg.refresh = step.refresh;
    tim_all_ul_epoch_next.cfg.warm_sweeps = step.sweeps;
    tim_all_ul_epoch_next.cfg.capture_thr = step.threshold;
    tim_all_ul_epoch_next.cfg.n_beam = step.n_beam;
    tim_all_ul_epoch_next.cfg.restart = 1'b0;
    tim_all_ul_epoch_cur = tim_all_ul_epoch_next;
    track_slot += 2;
    if (mark_pending) marked_slot[track_slot] = 1'b1;
    mark_pending = 1'b0;
    for (int s = 0; s < N_SUB; s++) for (int e = 0; e < ENTRIES; e++) acc[s][e] = '{0, 0};
    for (int symbol = 0; symbol < 2; symbol++) begin
      for (int s = 0; s < int'(step.subbands); s++) if (step.energy[s]) send_run(track_slot, s);
    end
    tim_ws_ul_slot_start = 1'b1;
    tim_ws_ul_abs_slot   = 16'(track_slot + 1);
    @(negedge clk);
    tim_ws_ul_slot_start = 1'b0;
    if (step.gives_set) set_plan.push_back('{slot: 16'(track_slot), mask: mask, keep: mask & ~step.energy});
  endtask

  // Each task that waits is called from one place, because the simulator of the coverage build copies a
  // waiting task into every caller.
  task automatic track_run();
    int held_count;
    track_slot = 8;
    held_count = 0;
    for (int s = 0; s < N_SUB; s++) avg_valid[s] = 1'b0;
    for (int s = 0; s < N_SUB; s++) dominant_first[s] = 3 * s;
    ws_seq_bank_free = 4'b1111;
    tim_all_ul_epoch_next.first_slot = '0;
    tim_all_ul_epoch_next.cfg.k_forget = 4'd0;
    make_plan();

    foreach (plan[index]) begin
      step_t step;
      step = plan[index];
      if (step.action == ACT_HW_RESET) begin
        repeat (20) @(negedge clk);
        rst_n = 1'b0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        for (int s = 0; s < N_SUB; s++) avg_valid[s] = 1'b0;
        repeat (2) @(negedge clk);
      end else begin
        armed = step.action;
      end
      for (int s = 0; s < N_SUB; s++) if (step.replace[s]) dominant_first[s] += N_ANT / 2;
      track_send(step);
      held[held_count] = '{slot: 16'(track_slot), check: step.check};
      for (int s = 0; s < N_SUB; s++) for (int e = 0; e < ENTRIES; e++) acc_held[held_count][s][e] = acc[s][e];
      held_count++;

      if (!step.defer) begin
        for (int h = 0; h < held_count; h++) begin
          for (int s = 0; s < N_SUB; s++) for (int e = 0; e < ENTRIES; e++) acc[s][e] = acc_held[h][s][e];
          for (int s = 0; s < N_SUB; s++) begin
            if (held[h].check[s]) begin
              check_job(s, 1'b0, int'(held[h].slot), !avg_valid[s]);
              avg_valid[s] = 1'b1;
              track_jobs++;
            end
          end
        end
        held_count = 0;
      end
      wait (armed == ACT_NONE);
    end
    repeat (50) @(negedge clk);
    close_job();
    $display("disables in a job %0d", disables);
    if (disables != 2) begin
      $error("%0d disables in a job, expected 2", disables);
      errors++;
    end
  endtask

  function automatic void finish_test();
    if (errors != 0) $display("TEST FAILED tb_job_chain errors=%0d", errors);
    if (errors != 0) $fatal(1, "tb_job_chain FAILED: %0d errors", errors);
    $display("tb_job_chain PASSED: %0d jobs, N_ANT %0d", jobs_checked, N_ANT);
    if (jobs_checked == 0) $fatal(1, "tb_job_chain checked nothing");
    $display("TEST PASSED tb_job_chain checks=%0d", jobs_checked);
    $finish;
  endfunction

  task automatic track_summary();
    string names[CLEAR_KINDS] = '{"hardware reset", "AVG valid clear", "soft reset in a write-back", "restart",
                                  "tracking loss"};
    string kinds[DECISION_KINDS] = '{"warm", "TRACK_EN clear", "first occasion after a skip", "AVG restart",
                                     "V valid clear", "refresh count"};
    if (report_queue.size() != 0 || set_plan.size() != 0) begin
      $error("%0d reports and %0d sets not seen", report_queue.size(), set_plan.size());
      errors++;
    end
    for (int k = 0; k < DECISION_KINDS; k++) begin
      $display("decisions %s: %0d", kinds[k], decision_count[k]);
      if (decision_count[k] == 0) begin
        $error("no decision of kind %s", kinds[k]);
        errors++;
      end
    end
    for (int k = 0; k < CLEAR_KINDS; k++) begin
      $display("clears of a set flag by %s: %0d", names[k], clear_count[k]);
      if (clear_count[k] == 0) begin
        $error("no clear of a set flag by %s", names[k]);
        errors++;
      end
    end
    $display("refresh lowered below the count %0d, clear in the decision cycle %0d, at a write-back end %0d",
             lowered_refresh, decision_cycle_clears, wb_end_clears);
    $display("clear pending %0d", pending_clears);
    $display("warm jobs without energy %0d, track_loss alarms %0d, %0d cycles after the done", warm_no_energy,
             loss_alarms, alarm_delay);
    $display("capture tests %0d: %0d kept, %0d lost", capture_checks, capture_kept, capture_lost);
    $display("beam count above the stored count and kept %0d, below and kept %0d, below and lost %0d",
             beam_up_kept, beam_down_kept, beam_down_lost);
    $display("warm jobs at a threshold of 0: %0d", zero_threshold_warm);
    $display("warm jobs between a skip and the occasion it marks %0d", warm_after_skip);
    $display("checks: %0d hold cycles, %0d write-backs, %0d headers, %0d jobs, %0d mask cycles", hold_checks,
             wb_checks, header_checks, track_jobs, mask_checks);
    if (lowered_refresh == 0 || decision_cycle_clears == 0 || wb_end_clears == 0 || pending_clears == 0 ||
        warm_no_energy == 0 || loss_alarms == 0 || warm_after_skip == 0 || capture_kept == 0 || capture_lost == 0 ||
        beam_up_kept == 0 || beam_down_kept == 0 || beam_down_lost == 0 || zero_threshold_warm == 0 || mask_checks == 0 ||
        loss_alarms != capture_lost) begin
      $error("a planned case did not occur");
      errors++;
    end
  endtask

  initial begin
    track_mode = $test$plusargs("track");
    errors = 0;
    jobs_checked = 0;
    set_slot = 10;
    sets_seen = 0;
    expected_jobs = N_SUB;
    cycle = 0;
    beats_seen = 0;
    jac_countdown = 0;
    trk_countdown = 0;
    trk_sel_energy = '0;
    model_job = '0;
    job_mask = '0;
    select_open = 1'b0;
    loss_cycle = 0;
    alarm_delay = -1;
    capture_checks = 0;
    capture_kept = 0;
    capture_lost = 0;
    beam_up_kept = 0;
    beam_down_kept = 0;
    beam_down_lost = 0;
    zero_threshold_warm = 0;
    mask_checks = 0;
    mask_window_closed = 1'b1;
    for (int s = 0; s < N_SUB; s++) begin
      model_mask[s] = '0;
      model_m[s] = 0;
      dominant_first[s] = -1;
    end
    job_running = 1'b0;
    job_open = 1'b0;
    in_wback = 1'b0;
    track_jobs = 0;
    disables = 0;
    lowered_refresh = 0;
    decision_cycle_clears = 0;
    wb_end_clears = 0;
    warm_after_skip = 0;
    pending_clears = 0;
    warm_no_energy = 0;
    loss_alarms = 0;
    hold_checks = 0;
    wb_checks = 0;
    header_checks = 0;
    for (int k = 0; k < DECISION_KINDS; k++) decision_count[k] = 0;
    for (int k = 0; k < CLEAR_KINDS; k++) clear_count[k] = 0;
    begin
      int start;
      start = 0;
      for (int r = 0; r < N_ANT; r++) begin
        row_start[r] = start;
        start += N_ANT - r;
      end
    end
    for (int s = 0; s < N_SUB; s++) for (int e = 0; e < ENTRIES; e++) acc[s][e] = '{0, 0};

    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl_all_enable = 1'b1;
    ctl_all_soft_reset = 1'b0;
    ctl_sel_rpt_ready = 1'b0;
    ctl_all_static = '0;
    ctl_all_static.ant64 = 1'b1;
    tim_all_ul_epoch_cur = '0;
    tim_all_ul_epoch_cur.cfg = '{
        n_beam: 5'(N_BEAM),
        n_subband: 3'd4,
        sweeps: 4'd8,
        k_forget: 4'd2,
        d_delay: 3'd2,
        out_shift: 3'd0,
        dl_shift: 3'd0,
        track_en: 1'b0,
        warm_sweeps: 2'd1,
        refresh: 9'd256,
        capture_thr: 8'd224,
        restart: 1'b0
    };
    tim_all_ul_epoch_next = tim_all_ul_epoch_cur;
    tim_all_ul_epoch_next.first_slot = 16'd12;
    tim_all_ul_epoch_next.cfg.k_forget = 4'd0;
    tim_ws_ul_slot_start = 1'b0;
    tim_ws_ul_abs_slot = '0;
    tim_all_realign = 1'b0;
    mac_cov_drain_valid = 1'b0;
    mac_cov_drain_subband = '0;
    mac_cov_drain_abs_slot = '0;
    mac_cov_drain_entry_base = '0;
    mac_cov_drain_entry = '0;
    ws_seq_bank_free = 4'b1101;  // subband 1 waits for its bank
    ws_seq_bank = 4'b0110;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // The tracking run is a process of its own, which keeps its compiled code out of the default run's
    if (track_mode) begin
      fork
        track_run();
      join
      track_summary();
      finish_test();
    end

    // Subbands 0 to 2 sound, subband 3 has no energy
    occasion(10);
    fork
      begin
        for (int s = 0; s < N_SUB; s++) check_job(s, s == 1, 10, 1'b1);
      end
      begin
        // The bank of subband 1 frees up well after its decomposition
        wait (u_seq.state == STATE_BANK && u_seq.subband == 2'd1);
        repeat (200) @(negedge clk);
        ws_seq_bank_free[1] = 1'b1;
      end
    join

    // A soft reset during the decomposition of subband 1 abandons the occasion
    occasion(12);
    check_job(0, 1'b0, 12, 1'b0);
    wait (u_seq.state == STATE_DECOMP && u_seq.subband == 2'd1);
    repeat (JAC_CYCLES / 2) @(negedge clk);
    ctl_all_soft_reset = 1'b1;
    repeat (3) @(negedge clk);
    if (!seq_ctl_quiet || !cov_ctl_quiet || !nrm_ctl_quiet || !sel_ctl_quiet) begin
      $error("units not quiet in soft reset");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
    repeat (JAC_CYCLES) @(negedge clk);
    if (!seq_idle() || sel_ws_wr_valid) begin
      $error("work left after soft reset");
      errors++;
    end

    // The next occasion runs whole, on AVG that stayed valid
    set_slot = 14;
    occasion(14);
    for (int s = 0; s < N_SUB; s++) check_job(s, 1'b0, 14, 1'b0);

    // Subband counts outside 1 to N_SUB are held to that range
    wait_sets(2);
    set_slot = 16;
    tim_all_ul_epoch_next.cfg.n_subband = 3'd7;
    occasion(16);
    for (int s = 0; s < N_SUB; s++) check_job(s, 1'b0, 16, 1'b0);

    wait_sets(3);
    set_slot = 18;
    set_mask = 4'b0001;
    set_keep = 4'b0000;
    tim_all_ul_epoch_next.cfg.n_subband = 3'd0;
    occasion(18);
    check_job(0, 1'b0, 18, 1'b0);
    repeat (2 * JOB_CYCLES) @(negedge clk);
    if (sel_ctl_rpt_valid || !seq_idle()) begin
      $error("a job ran past subband 0 with a subband count of 0");
      errors++;
    end
    expected_jobs = 3 * N_SUB + 2;

    if (jobs_checked != expected_jobs || sets_seen != 4) begin
      $error("%0d jobs checked and %0d sets seen", jobs_checked, sets_seen);
      errors++;
    end
    finish_test();
  end

  // The set record follows the last job
  always @(posedge clk) begin
    if (seq_ws_set_valid) begin
      sets_seen <= sets_seen + 1;
      if (track_mode) begin
        set_record_t record;
        record = (set_plan.size() != 0) ? set_plan.pop_front() : '0;
        if (seq_ws_set_mask != record.mask || seq_ws_set_keep != record.keep || seq_ws_set_abs_slot != record.slot ||
            seq_ws_set_d_delay != 3'd2) begin
          $error("set record mask %b keep %b slot %0d, expected %b %b %0d", seq_ws_set_mask, seq_ws_set_keep,
                 seq_ws_set_abs_slot, record.mask, record.keep, record.slot);
          errors++;
        end
      end else if (seq_ws_set_mask != set_mask || seq_ws_set_keep != set_keep || seq_ws_set_abs_slot != 16'(set_slot) ||
          seq_ws_set_d_delay != 3'd2) begin
        $error("set record mask %b keep %b slot %0d", seq_ws_set_mask, seq_ws_set_keep, seq_ws_set_abs_slot);
        errors++;
      end
    end
  end

  initial begin
    #4000000;
    $fatal(1, "tb_job_chain timed out");
  end

endmodule
