// ---------------------------------------------------------------------------
// NORMALIZER
// ---------------------------------------------------------------------------
// Block floating point: one power of two puts the trace in [2^29, 2^30) of the Q1.31 word.
class cm_jacobi_normalize;

  int shift;  // e = 29 - m, reported with the job
  bit no_energy;

  static function int leading_one(longint value);
    int lead = 0;
    for (int bit_index = 0; bit_index < 63; bit_index++) if (value[bit_index]) lead = bit_index;
    return lead;
  endfunction

  // x * 2^(29-m), halves rounded up, saturated to 32 bits
  static function longint scale(longint value, int m);
    longint limit = 64'sd1 <<< 31;
    longint scaled;
    if (m <= 30) begin
      // Guard the left shift; such an entry cannot occur in a PSD matrix
      if (value >= (64'sd1 <<< (m + 2))) return limit - 1;
      if (value < -(64'sd1 <<< (m + 2))) return -limit;
      scaled = ((value <<< (30 - m)) + 1) >>> 1;
    end else scaled = ((value >>> (m - 30)) + 1) >>> 1;
    if (scaled > limit - 1) return limit - 1;
    if (scaled < -limit) return -limit;
    return scaled;
  endfunction

  // Full Hermitian matrix of {re, im} Q1.31 words, as the Jacobi model loads it
  function void normalize(int n, longint avg_re[], longint avg_im[], longint trace,
                          output logic [63:0] words[]);
    int m;
    no_energy = (trace <= 0);
    m = no_energy ? 0 : leading_one(trace);
    shift = 29 - m;
    words = new[n * n];
    for (int r = 0; r < n; r++) begin
      for (int c = r; c < n; c++) begin
        int e = cm_jacobi_average::index(n, r, c);
        longint re = scale(avg_re[e], m);
        longint im = (r == c) ? 0 : scale(avg_im[e], m);
        longint neg_im = (im == -(64'sd1 <<< 31)) ? (64'sd1 <<< 31) - 1 : -im;
        words[r*n+c] = {32'(re), 32'(im)};
        words[c*n+r] = {32'(re), 32'(neg_im)};
      end
    end
  endfunction

endclass
