// Reference model of the Jacobi update and eigenvector arrays.
package cm_jacobi_model_pkg;

  // ---------------------------------------------------------------------------
  // FIXED-POINT HELPERS
  // ---------------------------------------------------------------------------
  class cm_jacobi_fixed;

    // Round half up, then drop shift bits
    static function longint round_shift(longint value, int shift);
      if (shift <= 0) return value <<< -shift;
      return (value + (64'sd1 <<< (shift - 1))) >>> shift;
    endfunction

    static function longint truncate_shift(longint value, int shift);
      if (shift <= 0) return value <<< -shift;
      return value >>> shift;
    endfunction

    static function longint max_of(int width);
      return (64'sd1 <<< (width - 1)) - 1;
    endfunction

    static function longint saturate(longint value, int width, ref int count);
      longint top = max_of(width);
      if (value > top) begin
        count++;
        return top;
      end
      if (value < -top - 1) begin
        count++;
        return -top - 1;
      end
      return value;
    endfunction

    static function longint sign_extend(longint value, int width);
      longint mask = (64'sd1 <<< width) - 1;
      value = value & mask;
      if (value[width-1]) value = value - (64'sd1 <<< width);
      return value;
    endfunction

  endclass

  `include "cm_jacobi_rot.sv"

  // ---------------------------------------------------------------------------
  // ARRAY MODEL
  // ---------------------------------------------------------------------------
  class cm_jacobi_model;

    int n;
    int a_w;  // A and diagonal word, Q1.(a_w-1)
    int v_w;  // V word, Q2.(v_w-2)
    cm_jacobi_rot rotator;

    longint a_re[][];  // A by position, full matrix kept Hermitian
    longint a_im[][];
    longint v_re[][];
    longint v_im[][];
    int label[];  // original index at each position
    int pair_count[][];  // rotations of each original index pair this sweep

    longint rot_c[];  // last step's rotations, by logical diagonal processor
    longint rot_g_re[];
    longint rot_g_im[];
    real unitary_start;  // |V^H V - I| of the loaded V

    int saturations;
    int step_total;
    string errors[$];

    bit bounds_apply = 1'b1;  // off for stress matrices that saturate
    real sweep_trace;  // trace at the start of the sweep
    real unitary_worst;
    real trace_worst;
    real unitary_bound;
    real trace_bound;

    function new(int n, int a_w = 32, int v_w = 32, int c_w = 24, bit ideal = 1'b0);
      this.n = n;
      this.a_w = a_w;
      this.v_w = v_w;
      rotator = new(a_w, c_w, ideal);
      a_re = new[n];
      a_im = new[n];
      v_re = new[n];
      v_im = new[n];
      pair_count = new[n];
      foreach (a_re[i]) begin
        a_re[i] = new[n];
        a_im[i] = new[n];
        v_re[i] = new[n];
        v_im[i] = new[n];
        pair_count[i] = new[n];
      end
      label = new[n];
      rot_c = new[n / 2];
      rot_g_re = new[n / 2];
      rot_g_im = new[n / 2];
    endfunction

    // -------------------------------------------------------------------------
    // LOAD
    // -------------------------------------------------------------------------
    // Words arrive as Q1.31 {re, im}. Narrower study words are rounded here.
    function void load(logic [63:0] words[]);
      int unused = 0;
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          longint re = cm_jacobi_fixed::sign_extend(longint'(words[i*n+j][63:32]), 32);
          longint im = cm_jacobi_fixed::sign_extend(longint'(words[i*n+j][31:0]), 32);
          a_re[i][j] =
              cm_jacobi_fixed::saturate(cm_jacobi_fixed::round_shift(re, 32 - a_w), a_w, unused);
          a_im[i][j] =
              cm_jacobi_fixed::saturate(cm_jacobi_fixed::round_shift(im, 32 - a_w), a_w, unused);
        end
      end
      mirror_lower();
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          v_re[i][j] = (i == j) ? (64'sd1 <<< (v_w - 2)) : 0;
          v_im[i][j] = 0;
        end
        label[i] = i;
      end
      saturations = 0;
      step_total = 0;
      unitary_worst = 0.0;
      unitary_start = 0.0;
      trace_worst = 0.0;
      errors.delete();
    endfunction

    // Start of a warm job: V as the store holds it (Q2.30), after load()
    function void load_v(longint start_re[][], longint start_im[][]);
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          v_re[i][j] = cm_jacobi_fixed::round_shift(start_re[i][j], 32 - v_w);
          v_im[i][j] = cm_jacobi_fixed::round_shift(start_im[i][j], 32 - v_w);
        end
      end
      unitary_start = unitary_error();
    endfunction

    // Current matrix as load words, for a job started on the held entries
    function void held_words(output logic [63:0] words[]);
      words = new[n * n];
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          logic [31:0] re = 32'(a_re[i][j] <<< (32 - a_w));
          logic [31:0] im = 32'(a_im[i][j] <<< (32 - a_w));
          words[i*n+j] = {re, im};
        end
      end
    endfunction

    // The arrays hold the upper triangle only, so the lower one is its mirror
    function void mirror_lower();
      int unused = 0;
      for (int i = 0; i < n; i++) begin
        a_im[i][i] = 0;
        for (int j = 0; j < i; j++) begin
          a_re[i][j] = a_re[j][i];
          a_im[i][j] = cm_jacobi_fixed::saturate(-a_im[j][i], a_w, unused);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // RUN
    // -------------------------------------------------------------------------
    function void run(int sweeps);
      for (int sweep = 0; sweep < sweeps; sweep++) begin
        begin_sweep();
        for (int step_index = 0; step_index < n - 1; step_index++) step(step_index);
        check_sweep(sweep);
      end
    endfunction

    function void step(int step_index);
      compute_rotations();
      apply_step(step_index);
    endfunction

    // Rotation parameters of every pair, from the matrix at the start of the step
    function void compute_rotations();
      for (int k = 0; k < n / 2; k++) begin
        longint c, g_re, g_im;
        rotator.rotation(a_re[2*k][2*k], a_re[2*k+1][2*k+1], a_re[2*k][2*k+1], a_im[2*k][2*k+1], c,
                         g_re, g_im);
        rot_c[k] = c;
        rot_g_re[k] = g_re;
        rot_g_im[k] = g_im;
      end
    endfunction

    function void apply_step(int step_index);
      for (int k = 0; k < n / 2; k++) count_pair(label[2*k], label[2*k+1]);

      // Two-sided update of the upper triangle
      for (int p = 0; p < n / 2; p++) begin
        for (int q = p; q < n / 2; q++) update_block(p, q);
      end
      mirror_lower();

      // Eigenvector columns
      for (int q = 0; q < n / 2; q++) rotate_v(q);

      exchange(step_index);
      step_total++;
    endfunction

    // -------------------------------------------------------------------------
    // TWO-SIDED UPDATE
    // -------------------------------------------------------------------------
    // Block (p, q) holds rows 2p, 2p+1 and columns 2q, 2q+1.
    // The new block is J_p^H X J_q with J = [c -g; g* c].
    function void update_block(int p, int q);
      longint x_re[2][2];
      longint x_im[2][2];
      longint y_re[2][2];
      longint y_im[2][2];
      int frac = rotator.c_frac;

      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < 2; s++) begin
          x_re[r][s] = a_re[2*p+r][2*q+s];
          x_im[r][s] = a_im[2*p+r][2*q+s];
        end
      end

      // Column rotation by J_q
      for (int r = 0; r < 2; r++) begin
        longint c = rot_c[q], gr = rot_g_re[q], gi = rot_g_im[q];
        y_re[r][0] = rnd(c * x_re[r][0] + gr * x_re[r][1] + gi * x_im[r][1], frac, a_w);
        y_im[r][0] = rnd(c * x_im[r][0] + gr * x_im[r][1] - gi * x_re[r][1], frac, a_w);
        y_re[r][1] = rnd(c * x_re[r][1] - gr * x_re[r][0] + gi * x_im[r][0], frac, a_w);
        y_im[r][1] = rnd(c * x_im[r][1] - gr * x_im[r][0] - gi * x_re[r][0], frac, a_w);
      end

      // Row rotation by J_p^H
      for (int s = 0; s < 2; s++) begin
        longint c = rot_c[p], gr = rot_g_re[p], gi = rot_g_im[p];
        x_re[0][s] = rnd(c * y_re[0][s] + gr * y_re[1][s] - gi * y_im[1][s], frac, a_w);
        x_im[0][s] = rnd(c * y_im[0][s] + gr * y_im[1][s] + gi * y_re[1][s], frac, a_w);
        x_re[1][s] = rnd(c * y_re[1][s] - gr * y_re[0][s] - gi * y_im[0][s], frac, a_w);
        x_im[1][s] = rnd(c * y_im[1][s] - gr * y_im[0][s] + gi * y_re[0][s], frac, a_w);
      end

      // A diagonal block keeps only a' and d' and writes b' as zero
      if (p == q) begin
        x_im[0][0] = 0;
        x_im[1][1] = 0;
        x_re[0][1] = 0;
        x_im[0][1] = 0;
      end

      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < 2; s++) begin
          a_re[2*p+r][2*q+s] = x_re[r][s];
          a_im[2*p+r][2*q+s] = x_im[r][s];
        end
      end
    endfunction

    function void rotate_v(int q);
      longint c = rot_c[q], gr = rot_g_re[q], gi = rot_g_im[q];
      int frac = rotator.c_frac;
      for (int r = 0; r < n; r++) begin
        longint x0_re = v_re[r][2*q], x0_im = v_im[r][2*q];
        longint x1_re = v_re[r][2*q+1], x1_im = v_im[r][2*q+1];
        v_re[r][2*q]   = rnd(c * x0_re + gr * x1_re + gi * x1_im, frac, v_w);
        v_im[r][2*q]   = rnd(c * x0_im + gr * x1_im - gi * x1_re, frac, v_w);
        v_re[r][2*q+1] = rnd(c * x1_re - gr * x0_re + gi * x0_im, frac, v_w);
        v_im[r][2*q+1] = rnd(c * x1_im - gr * x0_im - gi * x0_re, frac, v_w);
      end
    endfunction

    function longint rnd(longint value, int shift, int width);
      return
          cm_jacobi_fixed::saturate(cm_jacobi_fixed::round_shift(value, shift), width, saturations);
    endfunction

    // -------------------------------------------------------------------------
    // EXCHANGE
    // -------------------------------------------------------------------------
    // Circle method: position 0 stays, the rest move round one cycle of N-1
    function int next_position(int pos);
      if (pos == 0) return 0;
      if (pos == 1) return 2;
      if (pos == n - 2) return n - 1;
      if (pos % 2 == 0) return pos + 2;
      return pos - 2;
    endfunction

    function void exchange(int step_index);
      longint old_re[][] = a_re;
      longint old_im[][] = a_im;
      longint old_vre[][] = v_re;
      longint old_vim[][] = v_im;
      int old_label[] = label;
      int target[] = new[n];
      bit taken[] = new[n];

      foreach (target[pos]) begin
        target[pos] = next_position(pos);
        if (target[pos] < 0 || target[pos] >= n || taken[target[pos]])
          errors.push_back($sformatf("exchange of step %0d is not a permutation", step_index));
        else taken[target[pos]] = 1'b1;
      end
      if (errors.size() != 0) return;

      foreach (target[i]) begin
        label[target[i]] = old_label[i];
        foreach (target[j]) begin
          a_re[target[i]][target[j]] = old_re[i][j];
          a_im[target[i]][target[j]] = old_im[i][j];
        end
      end
      for (int r = 0; r < n; r++) begin
        foreach (target[j]) begin
          v_re[r][target[j]] = old_vre[r][j];
          v_im[r][target[j]] = old_vim[r][j];
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // INVARIANTS
    // -------------------------------------------------------------------------
    function void count_pair(int i, int j);
      if (i > j) begin
        int t = i;
        i = j;
        j = t;
      end
      pair_count[i][j]++;
    endfunction

    function real trace_real();
      real sum = 0.0;
      for (int i = 0; i < n; i++) sum += real'(a_re[i][i]);
      return sum / (2.0 ** (a_w - 1));
    endfunction

    function real unitary_error();
      real worst = 0.0;
      real scale = 2.0 ** (v_w - 2);
      for (int i = 0; i < n; i++) begin
        for (int j = i; j < n; j++) begin
          real sum_re = 0.0, sum_im = 0.0, err;
          for (int r = 0; r < n; r++) begin
            real xr = v_re[r][i] / scale, xi = v_im[r][i] / scale;
            real yr = v_re[r][j] / scale, yi = v_im[r][j] / scale;
            sum_re += xr * yr + xi * yi;
            sum_im += xr * yi - xi * yr;
          end
          if (i == j) sum_re -= 1.0;
          err = (sum_re < 0 ? -sum_re : sum_re) + (sum_im < 0 ? -sum_im : sum_im);
          if (err > worst) worst = err;
        end
      end
      return worst;
    endfunction

    // Bounds of the fixed-point study note: every rotation may move a column
    // norm by 2^-20 (the rotation's own bound on c^2 + |g|^2 - 1, or the
    // coefficient LSB for narrower study words), and every diagonal word
    // carries two roundings a step.
    function void begin_sweep();
      foreach (pair_count[i, j]) pair_count[i][j] = 0;
      sweep_trace = trace_real();
    endfunction

    function void check_sweep(int sweep);
      real trace_before = sweep_trace;
      real coef_step = (rotator.c_w >= 23) ? 2.0 ** -20 : 2.0 ** -(rotator.c_w - 3);
      real unitary, trace_change;

      for (int i = 0; i < n; i++) begin
        for (int j = i + 1; j < n; j++) begin
          if (pair_count[i][j] != 1)
            errors.push_back(
                $sformatf(
                "sweep %0d rotated pair (%0d, %0d) %0d times", sweep, i, j, pair_count[i][j]));
        end
      end

      foreach (label[pos]) begin
        if (label[pos] != pos)
          errors.push_back(
              $sformatf("sweep %0d ended with index %0d at position %0d", sweep, label[pos], pos));
      end

      unitary = unitary_error();
      unitary_bound = unitary_start + real'((n - 1) * (sweep + 1)) * coef_step + 2.0 ** -(v_w - 6);
      if (unitary > unitary_worst) unitary_worst = unitary;
      if (bounds_apply && unitary > unitary_bound)
        errors.push_back(
            $sformatf("sweep %0d: |V^H V - I| = %e over bound %e", sweep, unitary, unitary_bound));

      trace_change = trace_real() - trace_before;
      if (trace_change < 0) trace_change = -trace_change;
      trace_bound = real'(n - 1) * (coef_step * (trace_before < 0 ? -trace_before : trace_before)
                                   + real'(n) * 2.0 ** -(a_w - 2));
      if (trace_change > trace_worst) trace_worst = trace_change;
      if (bounds_apply && trace_change > trace_bound)
        errors.push_back(
            $sformatf("sweep %0d: trace moved by %e over bound %e", sweep, trace_change, trace_bound
            ));
    endfunction

    // -------------------------------------------------------------------------
    // RESULTS
    // -------------------------------------------------------------------------
    // Results scaled back to 32-bit words, as the arrays present them
    function longint diag_word(int pos);
      return a_re[pos][pos] <<< (32 - a_w);
    endfunction

    function logic [63:0] v_word(int row, int col);
      logic [31:0] re = 32'(v_re[row][col] <<< (32 - v_w));
      logic [31:0] im = 32'(v_im[row][col] <<< (32 - v_w));
      return {re, im};
    endfunction

    function void dump(int fd, string name, int dominant, int sweeps, logic [63:0] words[]);
      $fdisplay(fd, "case %s", name);
      $fdisplay(fd, "n %0d", n);
      $fdisplay(fd, "l %0d", dominant);
      $fdisplay(fd, "sweeps %0d", sweeps);
      $fdisplay(fd, "afrac 31");
      $fdisplay(fd, "vfrac 30");
      $fdisplay(fd, "matrix");
      foreach (words[i]) $fdisplay(fd, "%016x", words[i]);
      $fdisplay(fd, "diag");
      for (int p = 0; p < n; p++) $fdisplay(fd, "%08x", 32'(diag_word(p)));
      $fdisplay(fd, "v");
      for (int r = 0; r < n; r++) begin
        for (int c = 0; c < n; c++) $fdisplay(fd, "%016x", v_word(r, c));
      end
      $fdisplay(fd, "end");
    endfunction

  endclass

  `include "cm_jacobi_average.sv"
  `include "cm_jacobi_normalize.sv"
  `include "cm_track_model.sv"
  `include "cm_jacobi_select.sv"
  `include "cm_jacobi_job.sv"

endpackage
