// Unit testbench of the subspace selector: sort with ties, phase normalization and quantization.
module tb_subspace_sel;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;
  parameter int unsigned N_BEAM = 16;

  localparam int unsigned LOG_N = $clog2(N_ANT);
  localparam int unsigned SORT_STAGES = LOG_N * (LOG_N + 1) / 2;
  localparam int unsigned PERIOD = 2 + 20 + N_ANT / 8 + 3;
  localparam int unsigned SELECT_CYCLES = SORT_STAGES + 2 + N_BEAM * PERIOD;  // done to last write

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  logic                                      ctl_all_soft_reset;
  logic                                      seq_sel_start;
  logic        [ SUBBAND_W-1:0]              seq_sel_subband;
  logic                                      seq_sel_bank;
  logic        [           4:0]              seq_sel_n_beam;
  logic                                      seq_sel_write;
  logic        [ABS_SLOT_W-1:0]              seq_sel_abs_slot;
  logic signed [           6:0]              seq_sel_shift;
  logic        [           3:0]              seq_sel_sweeps;
  logic                                      seq_sel_no_energy;
  logic                                      seq_sel_restart;
  logic                                      seq_sel_warm;
  logic        [TRK_COUNT_W-1:0]             seq_sel_count;
  logic        [TRK_CAPTURE_W-1:0]           seq_sel_capture_thr;
  logic signed [TRK_ENERGY_W-1:0]            trk_sel_energy;
  bit                                        expected_warm;  // job fields are taken with the start only
  bit                                        expected_loss;
  logic                                      sel_seq_done;
  logic                                      sel_seq_loss;
  logic        [     N_ANT-1:0]              sel_seq_mask;
  logic                                      jac_sel_done;
  logic        [     N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag;
  logic        [           5:0]              sel_eig_rd_col;
  cm_jac_cpx_t [     N_ANT-1:0]              eig_sel_col;
  logic                                      sel_ws_wr_valid;
  logic        [ SUBBAND_W-1:0]              sel_ws_wr_subband;
  logic                                      sel_ws_wr_bank;
  logic        [           3:0]              sel_ws_wr_beam;
  logic        [     N_ANT-1:0][  CPX_W-1:0] sel_ws_wr_weights;
  logic                                      sel_ctl_rpt_valid;
  logic                                      ctl_sel_rpt_ready;
  cm_report_header_t                         sel_ctl_rpt_header;
  logic        [     N_ANT-1:0][JAC_A_W-1:0] sel_ctl_rpt_eigen;
  logic                                      sel_ctl_quiet;

  cm_subspace_sel #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM)
  ) u_dut (
      .*
  );

  // Reset falls before the first clock edge, so a random start state is cleared
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // EIGENVECTOR ARRAY, TWO-CYCLE COLUMN READ
  // ---------------------------------------------------------------------------
  int           errors;
  longint       v_re      [N_ANT][N_ANT];  // [row][column]
  longint       v_im      [N_ANT][N_ANT];
  logic   [5:0] column_s1;

  always @(posedge clk) begin
    if (rst_n && 32'(sel_eig_rd_col) >= N_ANT) begin
      $error("column read %0d out of range", sel_eig_rd_col);
      errors++;
    end
    column_s1 <= sel_eig_rd_col;
    for (int r = 0; r < N_ANT; r++) begin
      eig_sel_col[r].re <= 32'(v_re[r][column_s1%N_ANT]);
      eig_sel_col[r].im <= 32'(v_im[r][column_s1%N_ANT]);
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT WRITER, TAKES A RECORD A FEW CYCLES AFTER IT IS OFFERED
  // ---------------------------------------------------------------------------
  bit ready_hold;  // withhold ready, as a writer stalled on its AXI4 port does
  int ready_wait;
  int reports_taken;

  always @(negedge clk) begin
    ctl_sel_rpt_ready <= 1'b0;
    if (rst_n && sel_ctl_rpt_valid && !ctl_sel_rpt_ready && !ready_hold) begin
      if (ready_wait >= 3) begin
        ctl_sel_rpt_ready <= 1'b1;
        ready_wait = 0;
        reports_taken++;
      end else begin
        ready_wait++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  int     beams_checked;
  int     jobs_run;
  longint diag_value    [N_ANT];
  int     order         [N_ANT];
  int     cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Selection sort: larger value first, lower position first among equals
  function automatic void reference_order();
    bit used[N_ANT];
    for (int p = 0; p < N_ANT; p++) used[p] = 1'b0;
    for (int k = 0; k < N_ANT; k++) begin
      int best;
      best = -1;
      for (int p = 0; p < N_ANT; p++) begin
        if (!used[p] && (best < 0 || diag_value[p] > diag_value[best])) best = p;
      end
      order[k]   = best;
      used[best] = 1'b1;
    end
  endfunction

  // Sum of the m largest diagonal values, in the sorted order
  function automatic longint best_energy(int m);
    longint sum;
    sum = 0;
    for (int k = 0; k < m; k++) sum += diag_value[order[k]];
    return sum;
  endfunction

  // Positions of beams 0 to L-1
  function automatic logic [N_ANT-1:0] beam_mask(int n_beam);
    logic [N_ANT-1:0] mask;
    mask = '0;
    for (int k = 0; k < n_beam && k < N_ANT; k++) mask[order[k]] = 1'b1;
    return mask;
  endfunction

  function automatic longint random_energy();
    longint value;
    value = (longint'($signed($urandom)) <<< 4) ^ longint'($urandom % 16);
    return value;
  endfunction

  // CAPTURE TEST PER JOB
  // Jobs take four kinds in turn: cold with an energy that would flag, warm exactly at the threshold, warm one
  // LSB below it, and warm with any energy and threshold. The stored count differs from the beam count.
  int     loss_jobs;
  int     kept_jobs;
  int     boundary_jobs;
  longint job_energy;
  int     job_count;
  int     job_threshold;

  function automatic void capture_plan(int n_beam, bit write);
    longint best;
    longint target;
    longint at_limit;
    int     kind;
    kind = jobs_run % 4;
    job_count = $urandom % (N_BEAM + 1);
    if (job_count == n_beam && N_BEAM > 1) job_count = (job_count == 0) ? 1 : job_count - 1;
    job_threshold = (kind == 3) ? $urandom % 256 : 128 + $urandom % 128;
    best = best_energy(job_count);
    target = best * job_threshold;

    // Smallest E_prev that does not flag
    at_limit = (target >= 0) ? (target + 255) / 256 : -((-target) / 256);
    case (kind)
      0: job_energy = at_limit - 1;
      1: job_energy = at_limit;
      2: job_energy = at_limit - 1;
      default: job_energy = random_energy();
    endcase
    if (job_energy > (longint'(1) <<< (TRK_ENERGY_W - 1)) - 1 || job_energy < -(longint'(1) <<< (TRK_ENERGY_W - 1)))
      job_energy = random_energy();
    expected_warm = kind != 0;
    expected_loss = expected_warm && write && (job_energy * 256 < best * job_threshold);
    if (kind == 1 || kind == 2) boundary_jobs++;
  endfunction

  // The coefficient c + js of the phase section
  function automatic void phase_coefficient(longint re0, longint im0, output longint c,
                                            output longint s);
    longint x;
    longint y;
    longint p;
    longint q;
    if (re0 == 0 && im0 == 0) begin
      c = 1 << 17;
      s = 0;
      return;
    end
    x = re0;
    y = im0;
    p = 318375;
    q = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      p = -p;
    end
    for (int i = 0; i < 18; i++) begin
      longint x_shift;
      longint y_shift;
      longint p_shift;
      longint q_shift;
      x_shift = x >>> i;
      y_shift = y >>> i;
      p_shift = p >>> i;
      q_shift = q >>> i;
      if (y >= 0) begin
        x += y_shift;
        y -= x_shift;
        p += q_shift;
        q -= p_shift;
      end else begin
        x -= y_shift;
        y += x_shift;
        p -= q_shift;
        q += p_shift;
      end
    end
    c = (p + 2) >>> 2;
    s = (q + 2) >>> 2;
  endfunction

  function automatic longint saturate(longint value, int bits);
    longint top;
    top = (longint'(1) <<< (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic logic [31:0] reference_weight(int column, int row, longint c, longint s);
    longint r_re;
    longint r_im;
    longint w_re;
    longint w_im;
    r_re = saturate((v_re[row][column] + 2048) >>> 12, 20);
    r_im = saturate((v_im[row][column] + 2048) >>> 12, 20);
    w_re = saturate((r_re * c - r_im * s + (1 << 19)) >>> 20, 16);
    w_im = saturate((r_re * s + r_im * c + (1 << 19)) >>> 20, 16);
    if (row == 0) w_im = 0;
    return {w_im[15:0], w_re[15:0]};
  endfunction

  // Floating-point check of the same rotation, within two LSBs where nothing saturates
  function automatic int float_error(int column, int row, logic [31:0] weight);
    real phase;
    real a;
    real b;
    real want_re;
    real want_im;
    real got_re;
    real got_im;
    real error_re;
    real error_im;
    phase = (v_re[0][column] == 0 && v_im[0][column] == 0) ? 0.0 :
        $atan2(real'(v_im[0][column]), real'(v_re[0][column]));
    a = real'(v_re[row][column]) / 32768.0;
    b = real'(v_im[row][column]) / 32768.0;
    want_re = a * $cos(phase) + b * $sin(phase);
    want_im = b * $cos(phase) - a * $sin(phase);
    if (want_re > 32767.0 || want_re < -32768.0 || want_im > 32767.0 || want_im < -32768.0)
      return 0;
    got_re   = real'($signed(weight[15:0]));
    got_im   = real'($signed(weight[31:16]));
    error_re = got_re - want_re;
    error_im = got_im - want_im;
    if (error_re < 0) error_re = -error_re;
    if (error_im < 0) error_im = -error_im;
    return (error_re > 2.0 || error_im > 2.0) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // ONE JOB
  // ---------------------------------------------------------------------------
  // Header and eigenvalues of the offered record against the job and the reference order
  task automatic check_record(int subband, string label);
    if (sel_ctl_rpt_header.subband != SUBBAND_W'(subband) || sel_ctl_rpt_header.abs_slot != seq_sel_abs_slot ||
        $signed(sel_ctl_rpt_header.exponent) != seq_sel_shift || sel_ctl_rpt_header.sweeps != seq_sel_sweeps ||
        sel_ctl_rpt_header.no_energy != seq_sel_no_energy || sel_ctl_rpt_header.avg_replaced != seq_sel_restart ||
        sel_ctl_rpt_header.warm != expected_warm || sel_ctl_rpt_header.track_loss != expected_loss ||
        sel_ctl_rpt_header.position != '0 || sel_ctl_rpt_header.position_unknown || sel_ctl_rpt_header.reserved_top != '0 ||
        sel_ctl_rpt_header.reserved_sweeps != '0) begin
      $error("%s: report header wrong", label);
      errors++;
    end
    for (int k = 0; k < N_ANT; k++) begin
      if (sel_ctl_rpt_eigen[k] != 32'(diag_value[order[k]])) begin
        $error("%s: report eigenvalue %0d is %0d, expected %0d", label, k, $signed(sel_ctl_rpt_eigen[k]),
               diag_value[order[k]]);
        errors++;
      end
    end
  endtask

  task automatic run_job(int n_beam, bit write, int start_delay, string label, bit stalled = 1'b0);
    int     done_cycle;
    int     last_write_cycle;
    int     writes;
    bit     finished;
    bit     reported;
    int     subband;
    bit     bank;
    longint c;
    longint s;
    subband = $urandom % 4;
    bank = $urandom % 2;
    reference_order();
    capture_plan(n_beam, write);
    for (int p = 0; p < N_ANT; p++) jac_sel_diag[p] = 32'(diag_value[p]);
    trk_sel_energy = TRK_ENERGY_W'(job_energy);

    // Count and threshold are valid only from the start
    jac_sel_done = 1'b1;
    done_cycle   = cycle;
    @(negedge clk);
    jac_sel_done = 1'b0;
    repeat (start_delay) begin
      seq_sel_count = TRK_COUNT_W'($urandom % (N_BEAM + 1));
      seq_sel_capture_thr = TRK_CAPTURE_W'($urandom);
      @(negedge clk);
    end
    seq_sel_start     = 1'b1;
    seq_sel_subband   = SUBBAND_W'(subband);
    seq_sel_bank      = bank;
    seq_sel_n_beam    = 5'(n_beam);
    seq_sel_write     = write;
    seq_sel_abs_slot  = 16'($urandom);
    seq_sel_shift     = 7'($urandom);
    seq_sel_sweeps    = 4'(4 + $urandom % 7);
    seq_sel_no_energy = !write;
    seq_sel_restart   = 1'($urandom);
    seq_sel_warm      = expected_warm;
    seq_sel_count     = TRK_COUNT_W'(job_count);
    seq_sel_capture_thr = TRK_CAPTURE_W'(job_threshold);
    @(negedge clk);
    seq_sel_start = 1'b0;
    seq_sel_warm  = !expected_warm;

    writes = 0;
    finished = 1'b0;
    reported = 1'b0;
    last_write_cycle = 0;
    while (!finished) begin
      if (sel_ws_wr_valid) begin
        int beam;
        int mismatches;
        beam = sel_ws_wr_beam;
        last_write_cycle = cycle;
        mismatches = 0;
        if (!write || beam != writes || sel_ws_wr_subband != SUBBAND_W'(subband) || sel_ws_wr_bank != bank) begin
          $error("%s: write of beam %0d (expected %0d) subband %0d bank %0d", label, beam, writes,
                 sel_ws_wr_subband, sel_ws_wr_bank);
          errors++;
        end
        if (beam < n_beam) begin
          phase_coefficient(v_re[0][order[beam]], v_im[0][order[beam]], c, s);
        end
        for (int row = 0; row < N_ANT; row++) begin
          logic [31:0] want;
          want = (beam < n_beam) ? reference_weight(order[beam], row, c, s) : '0;
          if (sel_ws_wr_weights[row] != want) mismatches++;
          if (beam < n_beam) mismatches += float_error(order[beam], row, sel_ws_wr_weights[row]);
        end
        if (beam < n_beam && $signed(sel_ws_wr_weights[0][15:0]) < 0) mismatches++;
        if (mismatches != 0) begin
          $error("%s: beam %0d (column %0d) has %0d wrong weights", label, beam,
                 (beam < n_beam) ? order[beam] : -1, mismatches);
          errors++;
        end
        writes++;
        beams_checked++;
      end
      // The new record is offered with the done pulse, together with the loss and the mask
      if (sel_seq_done) begin
        reported = sel_ctl_rpt_valid;
        check_record(subband, label);
        if (sel_seq_loss !== expected_loss) begin
          $error("%s: loss %b, expected %b (E_prev %0d, E_best %0d of %0d values, threshold %0d)", label,
                 sel_seq_loss, expected_loss, job_energy, best_energy(job_count), job_count, job_threshold);
          errors++;
        end
        if (write && sel_seq_mask !== beam_mask(n_beam)) begin
          $error("%s: mask %h, expected %h", label, sel_seq_mask, beam_mask(n_beam));
          errors++;
        end
        if (sel_seq_loss === 1'b1) loss_jobs++;
        else kept_jobs++;
      end
      if (sel_seq_done) finished = 1'b1;
      @(negedge clk);
      if (cycle - done_cycle > 2 * SELECT_CYCLES + 100) begin
        $error("%s: selector did not finish", label);
        errors++;
        return;
      end
    end
    if (!reported) begin
      $error("%s: no report", label);
      errors++;
    end
    if (writes != (write ? N_BEAM : 0)) begin
      $error("%s: %0d beam writes, expected %0d", label, writes, write ? N_BEAM : 0);
      errors++;
    end
    jobs_run++;
    trk_sel_energy = TRK_ENERGY_W'(random_energy());
    seq_sel_count = TRK_COUNT_W'($urandom % (N_BEAM + 1));
    seq_sel_capture_thr = TRK_CAPTURE_W'($urandom);
    if (write && !stalled && start_delay < SORT_STAGES && last_write_cycle - done_cycle != SELECT_CYCLES) begin
      $error("%s: last write %0d cycles after done, expected %0d", label,
             last_write_cycle - done_cycle, SELECT_CYCLES);
      errors++;
    end
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic longint random_part();
    longint value;
    value = longint'($signed($urandom)) >>> 2;  // within Q2.30 unit range
    return value;
  endfunction

  function automatic void random_vectors();
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = 0; c < N_ANT; c++) begin
        v_re[r][c] = random_part();
        v_im[r][c] = random_part();
      end
    end
    // Special first elements: zero, negative real, pure imaginary, the most negative word
    v_re[0][0] = 0;
    v_im[0][0] = 0;
    v_re[0][1] = -(1 << 29);
    v_im[0][1] = 12345;
    v_re[0][2] = 0;
    v_im[0][2] = -(1 << 28);
    v_re[0][3] = -64'sh8000_0000;
    v_im[0][3] = -64'sh8000_0000;
    // A column at full scale saturates
    for (int r = 0; r < N_ANT; r++) begin
      v_re[r][4] = (r % 2) ? 64'sh7fff_ffff : -64'sh8000_0000;
      v_im[r][4] = 64'sh7fff_ffff;
    end
  endfunction

  // Values from a short list give many ties; the special columns sort to the top
  function automatic void tied_diagonal();
    longint choices[6];
    choices = '{0, 5, -3, 1000, 64'sh4000_0000, -64'sh8000_0000};
    for (int p = 0; p < N_ANT; p++) diag_value[p] = choices[$urandom%6];
    for (int p = 0; p < 5 && p < N_ANT; p++) diag_value[p] = 64'sh7fff_ffff;
  endfunction

  function automatic void random_diagonal();
    for (int p = 0; p < N_ANT; p++) diag_value[p] = longint'($signed($urandom));
  endfunction

  initial begin
    errors = 0;
    beams_checked = 0;
    jobs_run = 0;
    reports_taken = 0;
    ready_wait = 0;
    ready_hold = 1'b0;
    cycle = 0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl_all_soft_reset = 1'b0;
    seq_sel_start = 1'b0;
    seq_sel_subband = '0;
    seq_sel_bank = 1'b0;
    seq_sel_n_beam = '0;
    seq_sel_write = 1'b0;
    seq_sel_abs_slot = '0;
    seq_sel_shift = '0;
    seq_sel_sweeps = '0;
    seq_sel_no_energy = 1'b0;
    seq_sel_restart = 1'b0;
    seq_sel_warm = 1'b0;
    seq_sel_count = '0;
    seq_sel_capture_thr = '0;
    trk_sel_energy = '0;
    loss_jobs = 0;
    kept_jobs = 0;
    boundary_jobs = 0;
    expected_warm = 1'b0;
    expected_loss = 1'b0;
    jac_sel_done = 1'b0;
    jac_sel_diag = '0;
    random_vectors();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    $display("case ties");
    tied_diagonal();
    run_job(N_BEAM, 1'b1, 1, "ties full");
    tied_diagonal();
    run_job(N_BEAM / 2, 1'b1, 3, "ties half");

    $display("case random");
    for (int job = 0; job < 4; job++) begin
      random_vectors();
      random_diagonal();
      run_job(1 + $urandom % N_BEAM, 1'b1, $urandom % 4, $sformatf("random %0d", job));
    end

    $display("case extremes");
    for (int p = 0; p < N_ANT; p++) diag_value[p] = 64'sh7fff_ffff;
    run_job(N_BEAM, 1'b1, 1, "largest diagonal");
    for (int p = 0; p < N_ANT; p++) diag_value[p] = -64'sh8000_0000;
    run_job(N_BEAM, 1'b1, 1, "smallest diagonal");

    $display("case zeros");
    for (int p = 0; p < N_ANT; p++) diag_value[p] = 0;
    run_job(N_BEAM, 1'b1, 2, "all zero");

    $display("case late_start_and_no_write");
    tied_diagonal();
    run_job(N_BEAM, 1'b1, 60, "late start");
    run_job(N_BEAM, 1'b0, 1, "no energy");
    run_job(0, 1'b1, 1, "no beams");

    $display("case report_held");
    begin
      logic [JAC_A_W-1:0] held_eigen[N_ANT];
      logic [ABS_SLOT_W-1:0] held_slot;
      wait (!sel_ctl_rpt_valid);
      @(negedge clk);
      ready_hold = 1'b1;
      random_vectors();
      random_diagonal();
      run_job(N_BEAM, 1'b1, 1, "held first");
      for (int k = 0; k < N_ANT; k++) held_eigen[k] = 32'(diag_value[order[k]]);
      held_slot = seq_sel_abs_slot;
      random_vectors();
      random_diagonal();
      fork
        run_job(N_BEAM, 1'b1, 1, "held second", 1'b1);
        begin
          // The second job is sorted and started, but writes nothing while the first record is held
          repeat (SORT_STAGES + 4 * PERIOD) begin
            @(negedge clk);
            if (sel_ws_wr_valid || sel_seq_done || !sel_ctl_rpt_valid) begin
              $error("report held: write %0b done %0b record %0b", sel_ws_wr_valid, sel_seq_done,
                     sel_ctl_rpt_valid);
              errors++;
            end
            if (sel_ctl_rpt_header.abs_slot != held_slot) begin
              $error("report held: header changed");
              errors++;
            end
            for (int k = 0; k < N_ANT; k++) begin
              if (sel_ctl_rpt_eigen[k] != held_eigen[k]) begin
                $error("report held: eigenvalue %0d changed", k);
                errors++;
              end
            end
          end
          ready_hold = 1'b0;
        end
      join
    end

    $display("case soft_reset_with_record");
    wait (!sel_ctl_rpt_valid);
    @(negedge clk);
    ready_hold = 1'b1;
    random_diagonal();
    run_job(N_BEAM, 1'b1, 1, "record before soft reset");
    ctl_all_soft_reset = 1'b1;
    repeat (8) begin
      @(negedge clk);
      if (sel_ctl_quiet || !sel_ctl_rpt_valid) begin
        $error("soft reset with record: quiet %0b record %0b", sel_ctl_quiet, sel_ctl_rpt_valid);
        errors++;
      end
    end
    ready_hold = 1'b0;
    repeat (8) @(negedge clk);
    if (!sel_ctl_quiet || sel_ctl_rpt_valid) begin
      $error("soft reset with record: not quiet after the record was taken");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
    repeat (2) @(negedge clk);

    $display("case soft_reset");
    random_diagonal();
    jac_sel_diag = '0;
    jac_sel_done = 1'b1;
    @(negedge clk);
    jac_sel_done  = 1'b0;
    seq_sel_start = 1'b1;
    seq_sel_write = 1'b1;
    @(negedge clk);
    seq_sel_start = 1'b0;
    repeat (SORT_STAGES + 3 * PERIOD) @(negedge clk);
    ctl_all_soft_reset = 1'b1;
    repeat (2) @(negedge clk);
    repeat (4 * PERIOD) begin
      if (sel_ws_wr_valid || sel_seq_done || !sel_ctl_quiet) begin
        $error("soft reset: write %0b done %0b quiet %0b", sel_ws_wr_valid, sel_seq_done,
               sel_ctl_quiet);
        errors++;
      end
      @(negedge clk);
    end
    ctl_all_soft_reset = 1'b0;
    @(negedge clk);
    random_vectors();
    random_diagonal();
    run_job(N_BEAM, 1'b1, 1, "after soft reset");

    repeat (8) @(negedge clk);
    $display("capture test: %0d jobs flagged, %0d not, %0d at the threshold", loss_jobs, kept_jobs, boundary_jobs);
    if (loss_jobs == 0 || kept_jobs == 0 || boundary_jobs < 4) begin
      $error("capture test not exercised on both sides");
      errors++;
    end
    if (reports_taken != jobs_run) begin
      $error("%0d records taken for %0d jobs", reports_taken, jobs_run);
      errors++;
    end
    if (errors != 0) $display("TEST FAILED tb_subspace_sel errors=%0d", errors);
    if (errors != 0) $fatal(1, "tb_subspace_sel FAILED: %0d errors", errors);
    $display("tb_subspace_sel PASSED: %0d beams checked, N_ANT %0d", beams_checked, N_ANT);
    if (beams_checked == 0) $fatal(1, "tb_subspace_sel checked nothing");
    $display("TEST PASSED tb_subspace_sel checks=%0d", beams_checked);
    $finish;
  end

  initial begin
    #10000000;
    $fatal(1, "tb_subspace_sel timed out");
  end

endmodule
