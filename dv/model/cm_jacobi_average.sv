// ---------------------------------------------------------------------------
// COVARIANCE AVERAGING
// ---------------------------------------------------------------------------
// AVG of one subband, upper triangle packed row by row, 48-bit parts.
class cm_jacobi_average;

  int n;
  longint avg_re[];
  longint avg_im[];
  bit valid;  // cleared by reset, by a soft reset inside the pass and by an antenna count change

  function new(int n);
    this.n = n;
    avg_re = new[n * (n + 1) / 2];
    avg_im = new[n * (n + 1) / 2];
    valid  = 1'b0;
  endfunction

  static function int index(int n, int row, int col);
    return row * n - row * (row - 1) / 2 + (col - row);
  endfunction

  // One averaging pass with forgetting factor 1 - 2^-k. Returns the trace.
  function longint average(longint acc_re[], longint acc_im[], int k, output bit restart);
    longint trace = 0;
    longint offset = (k == 0) ? 0 : (64'sd1 <<< (k - 1));
    restart = !valid;
    foreach (avg_re[e]) begin
      if (!valid) begin
        avg_re[e] = acc_re[e];
        avg_im[e] = acc_im[e];
      end else begin
        avg_re[e] = avg_re[e] + ((acc_re[e] - avg_re[e] + offset) >>> k);
        avg_im[e] = avg_im[e] + ((acc_im[e] - avg_im[e] + offset) >>> k);
      end
    end
    for (int r = 0; r < n; r++) trace += avg_re[index(n, r, r)];
    valid = 1'b1;
    return trace;
  endfunction

endclass
