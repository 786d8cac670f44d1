// ---------------------------------------------------------------------------
// DIAGONAL ROTATION
// ---------------------------------------------------------------------------
// Rotation of one Hermitian 2x2 [a b; b* d]: c = cos(theta), g = sin(theta) e^(j phi).
class cm_jacobi_rot;

  localparam int VectorIterations = 18;
  localparam int RotateIterations = 20;
  localparam int NormBit = 18;  // leading one of the largest operand
  localparam longint GainE = 215844;  // K18 * 2^17
  localparam longint GainStart = 40752055;  // 2^26 / K20

  // atan(2^-i) in units of 2^-22 rad
  static const
  longint
  Alpha[RotateIterations] = '{
      3294199,
      1944679,
      1027515,
      521583,
      261803,
      131029,
      65531,
      32767,
      16384,
      8192,
      4096,
      2048,
      1024,
      512,
      256,
      128,
      64,
      32,
      16,
      8
  };

  int a_w;
  int c_w;
  int c_frac;
  bit ideal;  // real arithmetic rounded to the coefficient word, for the study only
  int hits[string];  // rotation cases seen, for the testbench's cover report
  longint theta;  // inner angle of the last rotation, Q2.22 rad

  function new(int a_w, int c_w, bit ideal);
    this.a_w = a_w;
    this.c_w = c_w;
    this.c_frac = c_w - 2;
    this.ideal = ideal;
  endfunction

  function void rotation(input longint a, input longint d, input longint b_re, input longint b_im,
                         output longint c, output longint g_re, output longint g_im);
    count_case(a, d, b_re, b_im);
    if (ideal) ideal_rotation(a, d, b_re, b_im, c, g_re, g_im);
    else begin
      cordic_rotation(a <<< (32 - a_w), d <<< (32 - a_w), b_re <<< (32 - a_w), b_im <<< (32 - a_w),
                      c, g_re, g_im, theta);
      if (c_w != 24) begin
        c = cm_jacobi_fixed::round_shift(c, 24 - c_w);
        g_re = cm_jacobi_fixed::round_shift(g_re, 24 - c_w);
        g_im = cm_jacobi_fixed::round_shift(g_im, 24 - c_w);
      end
    end
  endfunction

  function void count_case(longint a, longint d, longint b_re, longint b_im);
    longint top = abs_of(a - d) | abs_of(b_re) | abs_of(b_im);
    hits[(a<d)?"a below d" : (a==d)?"a equal d" : "a above d"]++;
    if (b_re == 0 && b_im == 0) hits["b zero"]++;
    else if (top < (64'sd1 <<< NormBit)) hits["small operands"]++;
    if (b_re < 0) hits["b folded"]++;
    if (b_re == -(64'sd1 <<< (a_w - 1)) || b_im == -(64'sd1 <<< (a_w - 1)))
      hits["b at minus full scale"]++;
    if (abs_of(a - d) >= (64'sd1 <<< (a_w - 1))) hits["a minus d beyond full scale"]++;
  endfunction

  // ---------------------------------------------------------------------------
  // CORDIC DATAPATH (bit exact)
  // ---------------------------------------------------------------------------
  static function void vectoring(ref longint x, ref longint y, ref longint z);
    for (int i = 0; i < VectorIterations; i++) begin
      longint x_shift = x >>> i;
      longint y_shift = y >>> i;
      if (y >= 0) begin
        x = x + y_shift;
        y = y - x_shift;
        z = z + Alpha[i];
      end else begin
        x = x - y_shift;
        y = y + x_shift;
        z = z - Alpha[i];
      end
    end
  endfunction

  static function void rotating(ref longint x, ref longint y, ref longint z);
    for (int i = 0; i < RotateIterations; i++) begin
      longint x_shift = x >>> i;
      longint y_shift = y >>> i;
      if (z >= 0) begin
        x = x - y_shift;
        y = y + x_shift;
        z = z - Alpha[i];
      end else begin
        x = x + y_shift;
        y = y - x_shift;
        z = z + Alpha[i];
      end
    end
  endfunction

  static function longint abs_of(longint value);
    return (value < 0) ? -value : value;
  endfunction

  static function void cordic_rotation(input longint a, input longint d, input longint b_re,
                                       input longint b_im, output longint c, output longint g_re,
                                       output longint g_im, output longint theta);
    longint e, m_e, bx, by, o, e_n, x_n, y_n;
    longint x, y, z, x1, z1, gain_e, z2, t;
    longint cos_t, sin_t, cos_p, sin_p, s, cp, sp, p_re, p_im;
    bit e_neg, fold, b_zero;
    int lead, shift;

    // Difference and half-plane fold
    e = a - d;
    e_neg = (e < 0);
    m_e = abs_of(e);
    fold = (b_re < 0);
    bx = fold ? -b_re : b_re;
    by = fold ? -b_im : b_im;
    b_zero = (b_re == 0) && (b_im == 0);

    // Common normalization
    o = m_e | abs_of(b_re) | abs_of(b_im);
    lead = NormBit;
    if (o != 0) begin
      lead = 0;
      for (int bit_index = 0; bit_index < 63; bit_index++) if (o[bit_index]) lead = bit_index;
    end
    shift = lead - NormBit;
    e_n = (shift >= 0) ? (m_e >>> shift) : (m_e <<< -shift);
    x_n = (shift >= 0) ? (bx >>> shift) : (bx <<< -shift);
    y_n = (shift >= 0) ? (by >>> shift) : (by <<< -shift);

    // Phase of b
    x = x_n <<< 4;
    y = y_n <<< 4;
    z = 0;
    vectoring(x, y, z);
    x1 = x;
    z1 = z;
    gain_e = (e_n * GainE) >>> 14;

    // Twice the inner angle
    x = gain_e;
    y = x1;
    z = 0;
    vectoring(x, y, z);
    z2 = z;
    t  = z2 >>> 1;

    // Sine and cosine of theta and phi
    x  = GainStart;
    y  = 0;
    z  = t;
    rotating(x, y, z);
    cos_t = x;
    sin_t = y;
    x = GainStart;
    y = 0;
    z = z1;
    rotating(x, y, z);
    cos_p = x;
    sin_p = y;

    // Cosine rounded, multiplier operands truncated
    c = (cos_t + 8) >>> 4;
    s = sin_t >>> 2;
    cp = cos_p >>> 2;
    sp = sin_p >>> 2;

    // Sign of theta and the undone fold go on the product, before its rounding
    p_re = s * cp;
    p_im = s * sp;
    if (e_neg != fold) begin
      p_re = -p_re;
      p_im = -p_im;
    end
    g_re = (p_re + (64'sd1 <<< 25)) >>> 26;
    g_im = (p_im + (64'sd1 <<< 25)) >>> 26;

    if (b_zero) begin
      c = 64'sd1 <<< 22;
      g_re = 0;
      g_im = 0;
    end

    theta = t;
  endfunction

  // ---------------------------------------------------------------------------
  // IDEAL ROTATION (study only)
  // ---------------------------------------------------------------------------
  function void ideal_rotation(input longint a, input longint d, input longint b_re,
                               input longint b_im, output longint c, output longint g_re,
                               output longint g_im);
    real mag, phi, angle, diff, scale;
    scale = 2.0 ** c_frac;
    diff = real'(a - d);
    mag = $sqrt(real'(b_re) * real'(b_re) + real'(b_im) * real'(b_im));
    phi = (b_re == 0 && b_im == 0) ? 0.0 : $atan2(real'(b_im), real'(b_re));
    angle = $atan2((diff < 0.0 ? -2.0 : 2.0) * mag, diff < 0.0 ? -diff : diff) / 2.0;
    theta = longint'($floor(angle * 2.0 ** 22 + 0.5));
    c = longint'($floor($cos(angle) * scale + 0.5));
    g_re = longint'($floor($sin(angle) * $cos(phi) * scale + 0.5));
    g_im = longint'($floor($sin(angle) * $sin(phi) * scale + 0.5));
  endfunction

endclass
