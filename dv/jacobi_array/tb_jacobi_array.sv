// Smoke testbench for the Jacobi and eigenvector arrays, checked in float64.
module tb_jacobi_array;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 16;
  parameter int unsigned LONG_SWEEPS = 8;

  localparam int unsigned N = N_ANT;
  localparam int unsigned P = N / 8;
  localparam int unsigned STEP_CYCLES = 63;  // the specification's step length
  localparam int unsigned STEP_BUDGET = 72;
  localparam real A_SCALE = 2.0 ** 31;
  localparam real V_SCALE = 2.0 ** 30;
  // Off-diagonal norm of V^H A V left after four sweeps and after the long job,
  // relative to the input's
  localparam real SHORT_OFF_LIMIT = 1.0e-3;
  localparam real LONG_OFF_LIMIT = 2.0e-4;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                enable = 1'b0;
  logic                                soft_reset = 1'b0;
  logic                                load_valid = 1'b0;
  cm_jac_load_t                        load_beat = '0;
  logic                                start = 1'b0;
  logic         [    3:0]              sweeps = 4'd4;
  logic         [    5:0]              rd_col = '0;
  logic                                jac_quiet;
  logic                                eig_quiet;
  logic                                busy;
  logic                                done;
  logic         [  N-1:0][JAC_A_W-1:0] diag;
  logic                                eig_start;
  logic                                rot_valid;
  cm_jac_rot_t  [N/2-1:0]              rot;
  logic                                step_done;
  cm_jac_cpx_t  [  N-1:0]              col;
  logic                                warm = 1'b0;
  logic                                eig_warm;
  logic                                row_load_valid = 1'b0;
  logic         [    5:0]              row_load_row = '0;
  cm_jac_cpx_t  [  N-1:0]              row_load_data = '0;
  logic         [    5:0]              rd_row = '0;
  cm_jac_cpx_t  [  N-1:0]              row;

  always #5 clk = ~clk;

  cm_jacobi_array #(
      .N_ANT(N)
  ) u_jac (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_enable    (enable),
      .ctl_all_soft_reset(soft_reset),
      .jac_ctl_quiet     (jac_quiet),
      .nrm_jac_load_valid(load_valid),
      .nrm_jac_load      (load_beat),
      .nrm_jac_start     (start),
      .nrm_jac_sweeps    (sweeps),
      .trk_jac_warm      (warm),
      .jac_busy          (busy),
      .jac_sel_done      (done),
      .jac_sel_diag      (diag),
      .jac_eig_start     (eig_start),
      .jac_eig_warm      (eig_warm),
      .jac_eig_rot_valid (rot_valid),
      .jac_eig_rot       (rot),
      .eig_jac_step_done (step_done)
  );

  cm_eigvec_array #(
      .N_ANT(N)
  ) u_eig (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(soft_reset),
      .eig_ctl_quiet     (eig_quiet),
      .jac_eig_start     (eig_start),
      .jac_eig_warm      (eig_warm),
      .jac_eig_rot_valid (rot_valid),
      .jac_eig_rot       (rot),
      .eig_jac_step_done (step_done),
      .sel_eig_rd_col    (rd_col),
      .eig_sel_col       (col),
      .trk_eig_load_valid(row_load_valid),
      .trk_eig_load_row  (row_load_row),
      .trk_eig_load_data (row_load_data),
      .trk_eig_rd_row    (rd_row),
      .eig_trk_row       (row)
  );

  // ---------------------------------------------------------------------------
  // CYCLE MONITOR
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  longint last_rot_cycle = -1;
  int     rot_strobes = 0;
  int     errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rot_valid) begin
      if (last_rot_cycle >= 0 && busy && cycle - last_rot_cycle != longint'(STEP_CYCLES)) begin
        $error("step length %0d cycles, expected %0d", cycle - last_rot_cycle, STEP_CYCLES);
        errors++;
      end
      if (last_rot_cycle >= 0 && busy && cycle - last_rot_cycle > longint'(STEP_BUDGET)) begin
        $error("step length %0d cycles over the budget of %0d", cycle - last_rot_cycle,
               STEP_BUDGET);
        errors++;
      end
      last_rot_cycle <= cycle;
      rot_strobes++;
    end
  end

  // ---------------------------------------------------------------------------
  // MATRIX AND ITS FLOAT64 COPY
  // ---------------------------------------------------------------------------
  real                a_re      [N] [N];
  real                a_im      [N] [N];
  cm_jac_cpx_t        a_fix     [N] [N];
  real                v_re      [N] [N];
  real                v_im      [N] [N];
  real                d_out     [N];
  cm_jac_cpx_t        v_fix     [N] [N];
  logic        [31:0] d_fix     [N];
  int unsigned        rng_state;

  function automatic real uniform();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return (real'(rng_state) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = uniform();
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Low-rank plus noise: rank strong directions over a white floor, trace
  // scaled to 3/8 of full scale as the normalizer does.
  task automatic make_matrix(input int unsigned seed, input int unsigned rank);
    real h_re  [N][N];
    real h_im  [N][N];
    real trace;
    rng_state = seed;
    for (int r = 0; r < N; r++) begin
      for (int k = 0; k < N; k++) begin
        real w;
        w = (k < rank) ? 10.0 / (k + 1) : 0.3;
        h_re[r][k] = w * gauss();
        h_im[r][k] = w * gauss();
      end
    end
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        a_re[r][c] = 0.0;
        a_im[r][c] = 0.0;
        for (int k = 0; k < N; k++) begin
          a_re[r][c] += h_re[r][k] * h_re[c][k] + h_im[r][k] * h_im[c][k];
          a_im[r][c] += h_im[r][k] * h_re[c][k] - h_re[r][k] * h_im[c][k];
        end
      end
    end
    trace = 0.0;
    for (int r = 0; r < N; r++) trace += a_re[r][r];
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        a_fix[r][c].re = $rtoi($floor(a_re[r][c] * 0.375 / trace * A_SCALE + 0.5));
        a_fix[r][c].im = (r == c) ? '0 : $rtoi($floor(a_im[r][c] * 0.375 / trace * A_SCALE + 0.5));
      end
    end
    // The float copy is the quantized matrix itself, so only the array's own rounding is measured.
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        a_re[r][c] = $itor($signed(a_fix[r][c].re)) / A_SCALE;
        a_im[r][c] = (r <= c) ? $itor($signed(a_fix[r][c].im)) / A_SCALE :
            -$itor($signed(a_fix[c][r].im)) / A_SCALE;
        if (r > c) a_re[r][c] = $itor($signed(a_fix[c][r].re)) / A_SCALE;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  // Lanes below the diagonal and diagonal imaginary parts carry noise, which
  // the array must ignore.
  task automatic load_matrix();
    for (int r = 0; r < N; r++) begin
      for (int g = r / 8; g < P; g++) begin
        @(negedge clk);
        load_valid          = 1'b1;
        load_beat.row       = 6'(r);
        load_beat.col_group = 3'(g);
        for (int l = 0; l < 8; l++) begin
          int c;
          c = 8 * g + l;
          if (c > r) load_beat.entry[l] = a_fix[r][c];
          else load_beat.entry[l] = '{re: $urandom(), im: $urandom()};
          if (c == r) load_beat.entry[l].re = a_fix[r][c].re;
        end
      end
    end
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  task automatic run_job(input int unsigned job_sweeps, output longint job_cycles,
                         input bit job_warm = 1'b0);
    longint      start_cycle;
    int unsigned expected_cycles;
    start  = 1'b1;
    sweeps = 4'(job_sweeps);
    warm   = job_warm;
    @(posedge clk);
    start_cycle = cycle;
    rot_strobes = 0;
    last_rot_cycle = -1;
    @(negedge clk);
    start = 1'b0;
    warm  = 1'b0;
    while (!done) @(posedge clk);
    job_cycles = cycle - start_cycle;
    expected_cycles = job_sweeps * (N - 1) * STEP_CYCLES + 14;
    $display("N=%0d S=%0d: %0d cycles from start to done, step %0d cycles", N, job_sweeps,
             job_cycles, STEP_CYCLES);
    if (job_cycles != longint'(expected_cycles)) begin
      $error("job took %0d cycles, expected %0d", job_cycles, expected_cycles);
      errors++;
    end
    @(negedge clk);
    if (eig_warm !== job_warm) begin
      $error("job of warm %b: warm flag %b", job_warm, eig_warm);
      errors++;
    end
    if (rot_strobes != job_sweeps * (N - 1)) begin
      $error("%0d rotation strobes, expected %0d", rot_strobes, job_sweeps * (N - 1));
      errors++;
    end
  endtask

  task automatic read_results();
    // Sampled at the falling edge, the column port shows the column set two edges earlier.
    for (int c = 0; c < N + 2; c++) begin
      @(negedge clk);
      if (c >= 2) begin
        for (int r = 0; r < N; r++) v_fix[r][c-2] = col[r];
      end
      rd_col = 6'(c);
    end
    for (int p = 0; p < N; p++) d_fix[p] = diag[p];
    for (int r = 0; r < N; r++) begin
      d_out[r] = $itor($signed(d_fix[r])) / A_SCALE;
      for (int c = 0; c < N; c++) begin
        v_re[r][c] = $itor($signed(v_fix[r][c].re)) / V_SCALE;
        v_im[r][c] = $itor($signed(v_fix[r][c].im)) / V_SCALE;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // WARM START
  // ---------------------------------------------------------------------------
  // a_fix becomes V^H A V, rounded to the load word, while the float copy keeps A
  task automatic rotate_into_basis();
    real t_re[N][N];
    real t_im[N][N];
    for (int r = 0; r < N; r++) begin
      for (int j = 0; j < N; j++) begin
        t_re[r][j] = 0.0;
        t_im[r][j] = 0.0;
        for (int c = 0; c < N; c++) begin
          t_re[r][j] += a_re[r][c] * v_re[c][j] - a_im[r][c] * v_im[c][j];
          t_im[r][j] += a_re[r][c] * v_im[c][j] + a_im[r][c] * v_re[c][j];
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      for (int j = i; j < N; j++) begin
        real sum_re = 0.0;
        real sum_im = 0.0;
        for (int r = 0; r < N; r++) begin
          sum_re += v_re[r][i] * t_re[r][j] + v_im[r][i] * t_im[r][j];
          sum_im += v_re[r][i] * t_im[r][j] - v_im[r][i] * t_re[r][j];
        end
        a_fix[i][j].re = $rtoi($floor(sum_re * A_SCALE + 0.5));
        a_fix[i][j].im = (i == j) ? '0 : $rtoi($floor(sum_im * A_SCALE + 0.5));
      end
    end
  endtask

  task automatic load_rows(input cm_jac_cpx_t v_words[N][N]);
    for (int r = 0; r < N; r++) begin
      @(negedge clk);
      row_load_valid = 1'b1;
      row_load_row   = 6'(r);
      for (int c = 0; c < N; c++) row_load_data[c] = v_words[r][c];
    end
    @(negedge clk);
    row_load_valid = 1'b0;
  endtask

  // Rows in order, each shown two edges after its address
  task automatic read_rows(input cm_jac_cpx_t v_words[N][N], output int mismatches);
    mismatches = 0;
    for (int r = 0; r < N + 2; r++) begin
      @(negedge clk);
      if (r >= 2) begin
        for (int c = 0; c < N; c++) if (row[c] !== v_words[r-2][c]) mismatches++;
      end
      rd_row = 6'(r);
    end
  endtask

  // ---------------------------------------------------------------------------
  // FLOAT64 CHECKS
  // ---------------------------------------------------------------------------
  function automatic real fabs(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real off_norm_input();
    real sum = 0.0;
    for (int r = 0; r < N; r++)
    for (int c = 0; c < N; c++) if (r != c) sum += a_re[r][c] ** 2 + a_im[r][c] ** 2;
    return $sqrt(sum);
  endfunction

  // Returns the off-diagonal norm of V^H A V, and checks its diagonal, the
  // trace and the unitarity of V.
  task automatic check_results(input string name, input int unsigned job_sweeps,
                               input real off_limit, output real off_norm);
    real av_re[N][N];
    real av_im[N][N];
    real b_re, b_im, off_sum, diag_err, gram_err, trace_in, trace_out, off_in;
    real trace_bound;
    real gram_bound;
    off_sum  = 0.0;
    diag_err = 0.0;
    gram_err = 0.0;
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        av_re[r][c] = 0.0;
        av_im[r][c] = 0.0;
        for (int k = 0; k < N; k++) begin
          av_re[r][c] += a_re[r][k] * v_re[k][c] - a_im[r][k] * v_im[k][c];
          av_im[r][c] += a_re[r][k] * v_im[k][c] + a_im[r][k] * v_re[k][c];
        end
      end
    end
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        real g_re, g_im;
        b_re = 0.0;
        b_im = 0.0;
        g_re = 0.0;
        g_im = 0.0;
        for (int k = 0; k < N; k++) begin
          b_re += v_re[k][r] * av_re[k][c] + v_im[k][r] * av_im[k][c];
          b_im += v_re[k][r] * av_im[k][c] - v_im[k][r] * av_re[k][c];
          g_re += v_re[k][r] * v_re[k][c] + v_im[k][r] * v_im[k][c];
          g_im += v_re[k][r] * v_im[k][c] - v_im[k][r] * v_re[k][c];
        end
        if (r == c) begin
          if (fabs(b_re - d_out[r]) > diag_err) diag_err = fabs(b_re - d_out[r]);
          g_re -= 1.0;
        end else begin
          off_sum += b_re ** 2 + b_im ** 2;
        end
        if ($sqrt(g_re ** 2 + g_im ** 2) > gram_err) gram_err = $sqrt(g_re ** 2 + g_im ** 2);
      end
    end
    off_norm = $sqrt(off_sum);
    off_in = off_norm_input();
    trace_in = 0.0;
    trace_out = 0.0;
    for (int r = 0; r < N; r++) begin
      trace_in += a_re[r][r];
      trace_out += d_out[r];
    end
    // Per step, each pair scales its trace by c^2 + |g|^2, which the rotation
    // section bounds to 1 +- 2^-20, and each diagonal entry takes at most 2^-30
    // of rounding error over its two passes.
    trace_bound = job_sweeps * (N - 1) * ((2.0 ** -20) * 1.01 * trace_in + N * (2.0 ** -30));
    // The same coefficient norm scales every rotated column pair of V, and each
    // entry takes one rounding of 2^-31 a step.
    gram_bound  = job_sweeps * (N - 1) * ((2.0 ** -20) + 2.0 * $sqrt(N) * (2.0 ** -31));
    $display("%s: off-norm %.3e -> %.3e, diag error %.3e, trace %.9f -> %.9f, max |V^H V - I| %.3e",
             name, off_in, off_norm, diag_err, trace_in, trace_out, gram_err);
    if (!(off_norm < off_limit * off_in)) begin
      $error("%s: off-diagonal norm of V^H A V above %.1e of the input", name, off_limit);
      errors++;
    end
    if (!(diag_err < 1.0e-5)) begin
      $error("%s: diagonal differs from V^H A V by %.3e", name, diag_err);
      errors++;
    end
    if (!(fabs(trace_out - trace_in) <= trace_bound)) begin
      $error("%s: trace moved by %.3e, bound %.3e", name, trace_out - trace_in, trace_bound);
      errors++;
    end
    if (!(gram_err <= gram_bound)) begin
      $error("%s: V not unitary, max |V^H V - I| = %.3e, bound %.3e", name, gram_err, gram_bound);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    longint             job_cycles;
    real                off_short;
    real                off_long;
    cm_jac_cpx_t        v_first       [N] [N];
    logic        [31:0] d_first       [N];
    int                 mismatches;
    longint             warm_cycles;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;

    // SHORT JOB
    make_matrix(32'h5eed_0001, 3);
    load_matrix();
    run_job(4, job_cycles);
    read_results();
    check_results("short", 4, SHORT_OFF_LIMIT, off_short);
    for (int r = 0; r < N; r++) begin
      d_first[r] = d_fix[r];
      for (int c = 0; c < N; c++) v_first[r][c] = v_fix[r][c];
    end

    // SAME MATRIX, LONGER JOB
    load_matrix();
    run_job(LONG_SWEEPS, job_cycles);
    if (N == 64 && LONG_SWEEPS == 8 && job_cycles > 36288) begin
      $error("eight sweeps took %0d cycles, over the 36,288 budget", job_cycles);
      errors++;
    end
    read_results();
    check_results("long", LONG_SWEEPS, LONG_OFF_LIMIT, off_long);
    if (!(off_long <= off_short || off_long < 1.0e-7)) begin
      $error("off-diagonal norm grew from %.3e to %.3e with more sweeps", off_short, off_long);
      errors++;
    end

    // SOFT RESET IN MID-JOB, THEN THE SHORT JOB AGAIN
    load_matrix();
    start = 1'b1;
    sweeps = 4'd4;
    last_rot_cycle = -1;
    @(negedge clk);
    start = 1'b0;
    repeat (5 * STEP_CYCLES + 17) @(negedge clk);
    soft_reset = 1'b1;
    repeat (3) @(negedge clk);
    if (busy || !jac_quiet || !eig_quiet) begin
      $error("soft reset: busy %b, quiet %b %b", busy, jac_quiet, eig_quiet);
      errors++;
    end
    repeat (12) begin
      @(negedge clk);
      if (done) begin
        $error("done after soft reset");
        errors++;
      end
    end
    soft_reset = 1'b0;
    load_matrix();
    run_job(4, job_cycles);
    read_results();
    check_results("after soft reset", 4, SHORT_OFF_LIMIT, off_short);
    mismatches = 0;
    for (int r = 0; r < N; r++) begin
      if (d_fix[r] !== d_first[r]) mismatches++;
      for (int c = 0; c < N; c++) if (v_fix[r][c] !== v_first[r][c]) mismatches++;
    end
    if (mismatches != 0) begin
      $error("rerun after soft reset differs from the first run in %0d words", mismatches);
      errors++;
    end

    // SECOND MATRIX BACK TO BACK
    make_matrix(32'h5eed_0002, N / 4);
    load_matrix();
    run_job(LONG_SWEEPS, job_cycles);
    read_results();
    check_results("second matrix", LONG_SWEEPS, LONG_OFF_LIMIT, off_long);

    // DIAGONAL MATRIX
    // Every rotation is the identity (c = 1, g = 0), and the positions return
    // after each sweep, so A and V must come back unchanged to the bit.
    rng_state = 32'h5eed_0003;
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) a_fix[r][c] = '0;
      a_fix[r][r].re = $rtoi(uniform() * 0.05 * A_SCALE);
    end
    load_matrix();
    run_job(4, job_cycles);
    read_results();
    mismatches = 0;
    for (int r = 0; r < N; r++) begin
      if (d_fix[r] !== a_fix[r][r].re) mismatches++;
      for (int c = 0; c < N; c++) begin
        if (v_fix[r][c].re !== ((r == c) ? 32'sh4000_0000 : 32'sh0) || v_fix[r][c].im !== '0)
          mismatches++;
      end
    end
    $display("diagonal matrix: %0d words differ from the input and the identity", mismatches);
    if (mismatches != 0) begin
      $error("diagonal matrix not returned unchanged");
      errors++;
    end

    // FULL-SCALE ENTRIES
    // Saturation is expected here, so only the fixed timing and known outputs are checked.
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        a_fix[r][c].re = (r == c || (r + c) % 2 == 0) ? 32'sh7fff_ffff : 32'sh8000_0000;
        a_fix[r][c].im = (r == c) ? '0 : (((r * 3 + c) % 4 < 2) ? 32'sh8000_0000 : 32'sh7fff_ffff);
      end
    end
    load_matrix();
    run_job(4, job_cycles);
    read_results();
    mismatches = 0;
    for (int r = 0; r < N; r++) begin
      if ($isunknown(d_fix[r])) mismatches++;
      for (int c = 0; c < N; c++) if ($isunknown(v_fix[r][c])) mismatches++;
    end
    if (mismatches != 0) begin
      $error("full-scale matrix left %0d unknown words", mismatches);
      errors++;
    end

    // WARM SWEEP ON A CONVERGED V
    // The V of a long job goes back in by rows, and one warm sweep on V^H A V must
    // leave the original A diagonal in the final V.
    make_matrix(32'h5eed_0004, N / 4);
    load_matrix();
    run_job(LONG_SWEEPS, job_cycles);
    read_results();
    check_results("before warm", LONG_SWEEPS, LONG_OFF_LIMIT, off_long);
    rotate_into_basis();
    for (int r = 0; r < N; r++) for (int c = 0; c < N; c++) v_first[r][c] = v_fix[r][c];
    repeat (80) @(negedge clk);
    load_rows(v_first);
    read_rows(v_first, mismatches);
    if (mismatches != 0) begin
      $error("%0d words of the loaded V read back wrong", mismatches);
      errors++;
    end
    load_matrix();
    run_job(1, job_cycles, 1'b1);
    warm_cycles = job_cycles;
    read_results();
    check_results("warm", LONG_SWEEPS + 1, LONG_OFF_LIMIT, off_long);

    // WARM SWEEP ON A REPLACED CHANNEL
    // An unrelated matrix in the basis of the V just left takes the same cycles as the converged one, and a
    // cold job follows it.
    for (int r = 0; r < N; r++) for (int c = 0; c < N; c++) v_first[r][c] = v_fix[r][c];
    make_matrix(32'h5eed_0005, N / 4);
    rotate_into_basis();
    repeat (80) @(negedge clk);
    load_rows(v_first);
    load_matrix();
    run_job(1, job_cycles, 1'b1);
    if (job_cycles != warm_cycles) begin
      $error("warm sweep on a replaced channel took %0d cycles, on the converged V %0d", job_cycles,
             warm_cycles);
      errors++;
    end
    load_matrix();
    run_job(4, job_cycles);

    if (errors != 0) begin
      $display("TEST FAILED jacobi_array errors=%0d", errors);
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("TEST PASSED jacobi_array checks=10");
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $fatal(1, "timeout");
  end

endmodule
