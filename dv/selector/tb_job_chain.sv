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
  logic [TRK_THR_W-1:0] seq_jac_threshold;
  logic seq_trk_warm;
  logic [SUBBAND_W-1:0] seq_trk_subband;
  logic [1:0] seq_trk_sweeps;
  logic seq_trk_wb_start;
  logic trk_seq_wb_done;
  logic seq_sel_warm;
  logic seq_sel_loss;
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

  cm_job_seq u_seq (
      .*,
      .cov_seq_no_bank(cov_ctl_alarm.no_bank),
      .tim_seq_restart(1'b0),
      .jac_seq_done   (jac_sel_done),
      .jac_seq_loss   (1'b0)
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
  // STAND-IN JACOBI AND EIGENVECTOR ARRAYS
  // ---------------------------------------------------------------------------
  // The loaded matrix is kept, the diagonal is handed back unchanged and V stays the identity. A V
  // write-back takes N_ANT + 2 cycles.
  logic [JAC_A_W-1:0] loaded_re     [N_ANT][N_ANT];
  logic [JAC_A_W-1:0] loaded_im     [N_ANT][N_ANT];
  int                 beats_seen;
  int                 jac_countdown;
  int                 wb_countdown;
  logic [        5:0] column_s1;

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
    if (ctl_all_soft_reset) jac_countdown <= 0;
    else if (nrm_jac_start) jac_countdown <= JAC_CYCLES - 1;
    else if (jac_countdown > 0) begin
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
    // With V the identity, beam b is the unit vector of antenna order[b]
    for (int b = 0; b < N_BEAM && trace != 0; b++) begin
      for (int a = 0; a < N_ANT; a++) begin
        if (written[b][a] != ((a == order[b]) ? 32'h0000_7fff : 32'h0)) begin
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
    if (trace != 0 && !bank_wait && last_write - start_cycle[subband] != JOB_CYCLES) begin
      $error("subband %0d: job took %0d cycles, expected %0d", subband, last_write - start_cycle[subband], JOB_CYCLES);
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
        e = word * LANES + lane;
        on_diagonal = 1'b0;
        for (int r = 0; r < N_ANT; r++) if (row_start[r] == e) on_diagonal = 1'b1;
        re = 0;
        im = 0;
        if (e < ENTRIES) begin
          re = longint'($urandom) << ($urandom % 8);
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

  initial begin
    errors = 0;
    jobs_checked = 0;
    set_slot = 10;
    sets_seen = 0;
    expected_jobs = N_SUB;
    cycle = 0;
    beats_seen = 0;
    jac_countdown = 0;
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
        angle_thr: 12'd715,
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

    // Subbands 0 to 2 sound, subband 3 has no energy
    occasion(10);
    fork
      begin
        for (int s = 0; s < N_SUB; s++) check_job(s, s == 1, 10, 1'b1);
      end
      begin
        // The bank of subband 1 frees up well after its decomposition
        wait (u_seq.state == u_seq.SEQ_BANK && u_seq.subband == 2'd1);
        repeat (200) @(negedge clk);
        ws_seq_bank_free[1] = 1'b1;
      end
    join

    // A soft reset during the decomposition of subband 1 abandons the occasion
    occasion(12);
    check_job(0, 1'b0, 12, 1'b0);
    wait (u_seq.state == u_seq.SEQ_DECOMP && u_seq.subband == 2'd1);
    repeat (JAC_CYCLES / 2) @(negedge clk);
    ctl_all_soft_reset = 1'b1;
    repeat (3) @(negedge clk);
    if (!seq_ctl_quiet || !cov_ctl_quiet || !nrm_ctl_quiet || !sel_ctl_quiet) begin
      $error("units not quiet in soft reset");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
    repeat (JAC_CYCLES) @(negedge clk);
    if (u_seq.state != u_seq.SEQ_IDLE || sel_ws_wr_valid) begin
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
    if (sel_ctl_rpt_valid || u_seq.state != u_seq.SEQ_IDLE) begin
      $error("a job ran past subband 0 with a subband count of 0");
      errors++;
    end
    expected_jobs = 3 * N_SUB + 2;

    if (jobs_checked != expected_jobs || sets_seen != 4) begin
      $error("%0d jobs checked and %0d sets seen", jobs_checked, sets_seen);
      errors++;
    end
    if (errors != 0) $display("TEST FAILED tb_job_chain errors=%0d", errors);
    if (errors != 0) $fatal(1, "tb_job_chain FAILED: %0d errors", errors);
    $display("tb_job_chain PASSED: %0d jobs, N_ANT %0d", jobs_checked, N_ANT);
    if (jobs_checked == 0) $fatal(1, "tb_job_chain checked nothing");
    $display("TEST PASSED tb_job_chain checks=%0d", jobs_checked);
    $finish;
  end

  // The set record follows the last job
  always @(posedge clk) begin
    if (seq_ws_set_valid) begin
      sets_seen <= sets_seen + 1;
      if (seq_ws_set_mask != set_mask || seq_ws_set_keep != set_keep || seq_ws_set_abs_slot != 16'(set_slot) ||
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
