// ---------------------------------------------------------------------------
// SUBSPACE SELECTOR
// ---------------------------------------------------------------------------
// Sort, phase normalization and Q1.15 quantization of the dominant V columns.
class cm_jacobi_select;

  localparam int Iterations = 18;
  localparam longint StartGain = 318375;  // 2^19 / K18

  int order[];  // positions by eigenvalue, largest first
  logic [31:0] eigenvalues[];  // sorted diagonal
  logic [31:0] weights[][];  // [beam][antenna], I in [15:0], Q in [31:16]

  static function longint saturate(longint value, int width);
    longint top = (64'sd1 <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // Larger value first, equal values keep the lower position first
  function void sort(longint diag[]);
    order = new[diag.size()];
    foreach (order[i]) order[i] = i;
    for (int i = 1; i < order.size(); i++) begin
      int key = order[i];
      int j = i - 1;
      while (j >= 0 && diag[order[j]] < diag[key]) begin
        order[j+1] = order[j];
        j--;
      end
      order[j+1] = key;
    end
    eigenvalues = new[diag.size()];
    foreach (order[i]) eigenvalues[i] = 32'(diag[order[i]]);
  endfunction

  // c + js close to 2^17 conj(v0) / |v0|
  static function void phase(input longint v0_re, input longint v0_im, output longint c,
                             output longint s);
    longint x = v0_re, y = v0_im, p = StartGain, q = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      p = -p;
    end
    for (int i = 0; i < Iterations; i++) begin
      longint x_shift = x >>> i, y_shift = y >>> i, p_shift = p >>> i, q_shift = q >>> i;
      if (y >= 0) begin
        x = x + y_shift;
        y = y - x_shift;
        p = p + q_shift;
        q = q - p_shift;
      end else begin
        x = x - y_shift;
        y = y + x_shift;
        p = p - q_shift;
        q = q + p_shift;
      end
    end
    c = (p + 2) >>> 2;
    s = (q + 2) >>> 2;
    if (v0_re == 0 && v0_im == 0) begin
      c = 64'sd1 <<< 17;
      s = 0;
    end
  endfunction

  static function logic [31:0] quantize(longint v_re, longint v_im, longint c, longint s,
                                        bit first);
    longint r_re = saturate((v_re + (64'sd1 <<< 11)) >>> 12, 20);
    longint r_im = saturate((v_im + (64'sd1 <<< 11)) >>> 12, 20);
    longint w_re = saturate((r_re * c - r_im * s + (64'sd1 <<< 19)) >>> 20, 16);
    longint w_im = saturate((r_re * s + r_im * c + (64'sd1 <<< 19)) >>> 20, 16);
    if (first) w_im = 0;
    return {16'(w_im), 16'(w_re)};
  endfunction

  // Weights of beams 0 to n_beam_max - 1 from the Jacobi model's final state
  function void select(cm_jacobi_model model, int beams, int n_beam_max);
    longint diag[];
    int n = model.n;
    diag = new[n];
    foreach (diag[p]) diag[p] = cm_jacobi_fixed::sign_extend(model.diag_word(p), 32);
    sort(diag);
    weights = new[n_beam_max];
    foreach (weights[b]) begin
      weights[b] = new[n];
      for (int a = 0; a < n; a++) weights[b][a] = '0;
      if (b < beams) begin
        int col = order[b];
        logic [63:0] v0 = model.v_word(0, col);
        longint c, s;
        phase(cm_jacobi_fixed::sign_extend(longint'(v0[63:32]), 32), cm_jacobi_fixed::sign_extend(
              longint'(v0[31:0]), 32), c, s);
        for (int a = 0; a < n; a++) begin
          logic [63:0] v = model.v_word(a, col);
          weights[b][a] = quantize(
              cm_jacobi_fixed::sign_extend(
                  longint'(v[63:32]), 32
              ),
              cm_jacobi_fixed::sign_extend(
                  longint'(v[31:0]), 32
              ),
              c,
              s,
              a == 0
          );
        end
      end
    end
  endfunction

endclass
