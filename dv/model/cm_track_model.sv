// ---------------------------------------------------------------------------
// TRACKING TRANSFORM
// ---------------------------------------------------------------------------
// A0 = Vt^H Rn Vt, upper triangle, in the word format of the normalizer.
class cm_track_model;

  localparam int T_W = 36;  // TRK_T_W
  localparam int LOAD_W = 6 + 3 + 8 * 64;  // bits of cm_jac_load_t

  typedef logic signed [127:0] wide_t;  // exact products and sums, far above the 74-bit accumulator
  typedef logic [LOAD_W-1:0] load_beat_t;

  static function real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  static function longint part(logic [31:0] word);
    return longint'(signed'(word));
  endfunction

  // Round half up, arithmetic shift, saturate to width bits
  static function longint round_saturate(wide_t sum, int shift, int width);
    wide_t rounded;
    wide_t top;
    rounded = (sum + (wide_t'(1) <<< (shift - 1))) >>> shift;
    top = (wide_t'(1) <<< (width - 1)) - 1;
    if (rounded > top) return longint'(top);
    if (rounded < -top - 1) return longint'(-top - 1);
    return longint'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // TRANSFORM
  // ---------------------------------------------------------------------------
  static function void transform(int n, logic [63:0] rn_words[], longint v_re[][], longint v_im[][],
                                 output logic [63:0] a0_words[]);
    longint t_re[][];
    longint t_im[][];
    wide_t sum_re;
    wide_t sum_im;

    // Phase 1, T = (Rn * 2^3) V with LSB 2^-34. Only the upper triangle of Rn is read.
    t_re = new[n];
    t_im = new[n];
    for (int r = 0; r < n; r++) begin
      t_re[r] = new[n];
      t_im[r] = new[n];
      for (int j = 0; j < n; j++) begin
        sum_re = 0;
        sum_im = 0;
        for (int c = 0; c < n; c++) begin
          wide_t b_re;
          wide_t b_im;
          wide_t a_re;
          wide_t a_im;
          if (c >= r) begin
            b_re = wide_t'(part(rn_words[r*n+c][63:32])) <<< 3;
            b_im = wide_t'(part(rn_words[r*n+c][31:0])) <<< 3;
          end else begin
            b_re = wide_t'(part(rn_words[c*n+r][63:32])) <<< 3;
            b_im = -(wide_t'(part(rn_words[c*n+r][31:0])) <<< 3);
          end
          a_re = wide_t'(v_re[c][j]);
          a_im = wide_t'(v_im[c][j]);
          sum_re += b_re * a_re - b_im * a_im;
          sum_im += b_re * a_im + b_im * a_re;
        end
        t_re[r][j] = round_saturate(sum_re, 30, T_W);
        t_im[r][j] = round_saturate(sum_im, 30, T_W);
      end
    end

    // Phase 2, A0 = V^H T on and above the diagonal
    a0_words = new[n * n];
    for (int i = 0; i < n; i++) begin
      for (int j = i; j < n; j++) begin
        longint a0_re;
        longint a0_im;
        longint mirror_im;
        sum_re = 0;
        sum_im = 0;
        for (int r = 0; r < n; r++) begin
          wide_t a_re;
          wide_t a_im;
          a_re = wide_t'(v_re[r][i]);
          a_im = -wide_t'(v_im[r][i]);
          sum_re += a_re * wide_t'(t_re[r][j]) - a_im * wide_t'(t_im[r][j]);
          sum_im += a_re * wide_t'(t_im[r][j]) + a_im * wide_t'(t_re[r][j]);
        end
        a0_re = round_saturate(sum_re, 33, 32);
        a0_im = (i == j) ? 0 : round_saturate(sum_im, 33, 32);

        // Lower triangle mirrored as the normalizer does, with -(-2^31) saturated
        mirror_im = (a0_im == -(64'sd1 <<< 31)) ? (64'sd1 <<< 31) - 1 : -a0_im;
        a0_words[i*n+j] = {32'(a0_re), 32'(a0_im)};
        a0_words[j*n+i] = {32'(a0_re), 32'(mirror_im)};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // LOAD BEATS
  // ---------------------------------------------------------------------------
  // Beats in the normalizer's order, each packed as cm_jac_load_t ({row, col_group, entry[7..0]}).
  // Lanes left of the diagonal carry zero.
  static function void beats(int n, logic [63:0] words[], output load_beat_t beat_list[$]);
    beat_list.delete();
    for (int r = 0; r < n; r++) begin
      for (int g = r / 8; g < n / 8; g++) begin
        load_beat_t beat;
        beat = '0;
        beat[LOAD_W-1-:6] = 6'(r);
        beat[8*64+:3] = 3'(g);
        for (int lane = 0; lane < 8; lane++) begin
          int c;
          c = 8 * g + lane;
          if (c > r) beat[64*lane+:64] = words[r*n+c];
          else if (c == r) beat[64*lane+:64] = {words[r*n+c][63:32], 32'd0};
        end
        beat_list.push_back(beat);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  static function real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  static function longint quantize(real value, int frac, int width);
    real scaled;
    longint top;
    longint rounded;
    scaled = value * (2.0 ** frac);
    top = (64'sd1 <<< (width - 1)) - 1;
    if (scaled >= real'(top)) return top;
    if (scaled <= -real'(top) - 1.0) return -top - 1;
    rounded = longint'($floor(scaled + 0.5));
    return rounded;
  endfunction

  // Random unitary by Gram-Schmidt in real arithmetic, quantized to Q2.30
  static function void random_unitary(int n, output longint v_re[][], output longint v_im[][]);
    real q_re[][];
    real q_im[][];
    q_re = new[n];
    q_im = new[n];
    foreach (q_re[r]) begin
      q_re[r] = new[n];
      q_im[r] = new[n];
      for (int c = 0; c < n; c++) begin
        q_re[r][c] = 2.0 * uniform() - 1.0;
        q_im[r][c] = 2.0 * uniform() - 1.0;
      end
    end

    // Modified Gram-Schmidt, twice over for a clean basis
    for (int pass = 0; pass < 2; pass++) begin
      for (int j = 0; j < n; j++) begin
        real norm;
        for (int k = 0; k < j; k++) begin
          real dot_re;
          real dot_im;
          dot_re = 0.0;
          dot_im = 0.0;
          for (int r = 0; r < n; r++) begin
            dot_re += q_re[r][k] * q_re[r][j] + q_im[r][k] * q_im[r][j];
            dot_im += q_re[r][k] * q_im[r][j] - q_im[r][k] * q_re[r][j];
          end
          for (int r = 0; r < n; r++) begin
            q_re[r][j] -= dot_re * q_re[r][k] - dot_im * q_im[r][k];
            q_im[r][j] -= dot_re * q_im[r][k] + dot_im * q_re[r][k];
          end
        end
        norm = 0.0;
        for (int r = 0; r < n; r++) norm += q_re[r][j] * q_re[r][j] + q_im[r][j] * q_im[r][j];
        norm = $sqrt(norm);
        for (int r = 0; r < n; r++) begin
          q_re[r][j] /= norm;
          q_im[r][j] /= norm;
        end
      end
    end

    v_re = new[n];
    v_im = new[n];
    foreach (v_re[r]) begin
      v_re[r] = new[n];
      v_im[r] = new[n];
      for (int c = 0; c < n; c++) begin
        v_re[r][c] = quantize(q_re[r][c], 30, 32);
        v_im[r][c] = quantize(q_im[r][c], 30, 32);
      end
    end
  endfunction

  // Hermitian Rn of rank about n/4 with its trace near 0.4, as normalizer words
  static function void random_covariance(int n, output logic [63:0] words[]);
    int  rank;
    real g_re  [][];
    real g_im  [][];
    real trace;
    real scale;
    rank  = (n / 4 > 0) ? n / 4 : 1;
    g_re  = new[n];
    g_im  = new[n];
    trace = 0.0;
    foreach (g_re[r]) begin
      g_re[r] = new[rank];
      g_im[r] = new[rank];
      for (int k = 0; k < rank; k++) begin
        g_re[r][k] = 2.0 * uniform() - 1.0;
        g_im[r][k] = 2.0 * uniform() - 1.0;
        trace += g_re[r][k] * g_re[r][k] + g_im[r][k] * g_im[r][k];
      end
    end
    scale = 0.4 / trace;
    words = new[n * n];
    for (int r = 0; r < n; r++) begin
      for (int c = r; c < n; c++) begin
        real sum_re;
        real sum_im;
        longint re;
        longint im;
        longint mirror_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int k = 0; k < rank; k++) begin
          sum_re += g_re[r][k] * g_re[c][k] + g_im[r][k] * g_im[c][k];
          sum_im += g_im[r][k] * g_re[c][k] - g_re[r][k] * g_im[c][k];
        end
        re = quantize(sum_re * scale, 31, 32);
        im = (r == c) ? 0 : quantize(sum_im * scale, 31, 32);
        mirror_im = (im == -(64'sd1 <<< 31)) ? (64'sd1 <<< 31) - 1 : -im;
        words[r*n+c] = {32'(re), 32'(im)};
        words[c*n+r] = {32'(re), 32'(mirror_im)};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SELF-CHECK AGAINST REAL ARITHMETIC
  // ---------------------------------------------------------------------------
  // Every part of A0 must lie within 2^-32 + 2^-35 * sum_r (|Re V[r][i]| + |Im V[r][i]|) of
  // V^H Rn V in reals: half an LSB for the final rounding and half a T LSB through column i of V.
  // The tolerance is 2^-40 on top, for the real sums. Inputs are chosen so that nothing saturates.
  static function int check_against_real(int n, logic [63:0] rn_words[], longint v_re[][],
                                         longint v_im[][], ref real worst_ratio);
    logic [63:0] a0_words[];
    real t_re[][];
    real t_im[][];
    int errors;
    errors = 0;
    transform(n, rn_words, v_re, v_im, a0_words);

    t_re = new[n];
    t_im = new[n];
    for (int r = 0; r < n; r++) begin
      t_re[r] = new[n];
      t_im[r] = new[n];
      for (int j = 0; j < n; j++) begin
        real sum_re;
        real sum_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int c = 0; c < n; c++) begin
          real rn_re;
          real rn_im;
          real vr;
          real vi;
          if (c >= r) begin
            rn_re = real'(part(rn_words[r*n+c][63:32]));
            rn_im = real'(part(rn_words[r*n+c][31:0]));
          end else begin
            rn_re = real'(part(rn_words[c*n+r][63:32]));
            rn_im = -real'(part(rn_words[c*n+r][31:0]));
          end
          vr = real'(v_re[c][j]);
          vi = real'(v_im[c][j]);
          sum_re += rn_re * vr - rn_im * vi;
          sum_im += rn_re * vi + rn_im * vr;
        end
        t_re[r][j] = sum_re / (2.0 ** 61);
        t_im[r][j] = sum_im / (2.0 ** 61);
      end
    end

    for (int i = 0; i < n; i++) begin
      real column_sum;
      real bound;
      column_sum = 0.0;
      for (int r = 0; r < n; r++) begin
        column_sum += (magnitude(real'(v_re[r][i])) + magnitude(real'(v_im[r][i]))) / (2.0 ** 30);
      end
      bound = 2.0 ** -32 + column_sum * 2.0 ** -35 + 2.0 ** -40;
      for (int j = i; j < n; j++) begin
        real want_re;
        real want_im;
        real got_re;
        real got_im;
        real error;
        want_re = 0.0;
        want_im = 0.0;
        for (int r = 0; r < n; r++) begin
          real vr;
          real vi;
          vr = real'(v_re[r][i]) / (2.0 ** 30);
          vi = -real'(v_im[r][i]) / (2.0 ** 30);
          want_re += vr * t_re[r][j] - vi * t_im[r][j];
          want_im += vr * t_im[r][j] + vi * t_re[r][j];
        end
        if (i == j) want_im = 0.0;
        got_re = real'(part(a0_words[i*n+j][63:32])) / (2.0 ** 31);
        got_im = real'(part(a0_words[i*n+j][31:0])) / (2.0 ** 31);
        if (magnitude(want_re) >= 1.0 || magnitude(want_im) >= 1.0) begin
          $display("track model: A0[%0d][%0d] = %f %f is out of range", i, j, want_re, want_im);
          errors++;
          continue;
        end
        error = (magnitude(got_re - want_re) > magnitude(got_im - want_im)) ?
            magnitude(got_re - want_re) : magnitude(got_im - want_im);
        if (error / bound > worst_ratio) worst_ratio = error / bound;
        if (error > bound) begin
          if (errors < 10) begin
            $display("track model: A0[%0d][%0d] = %.12f %.12f, real %.12f %.12f, bound %g", i, j,
                     got_re, got_im, want_re, want_im, bound);
          end
          errors++;
        end
      end
    end
    return errors;
  endfunction

endclass
