// Self-checking unit testbench for the Jacobi diagonal processor.
module tb_jacobi_diag;

  import cm_pkg::*;

  localparam longint SPEC_LATENCY = 32;
  localparam int RANDOM_PAIRS = 20000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real ANGLE_BOUND = 1.0 / 65536.0;  // 2^-16 rad
  localparam real NORM_BOUND = 1.0 / 1048576.0;  // 2^-20
  localparam real OFFDIAG_BOUND = 1.0 / 32768.0;  // 2^-15 of the eigenvalue spread
  localparam real Q22 = 4194304.0;

  logic         clk;
  logic         rst_n;
  logic         pair_valid;
  cm_jac_pair_t pair;
  logic         rot_valid;
  cm_jac_rot_t  rot;

  cm_jacobi_diag u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .jac_diag_pair_valid_s0(pair_valid),
      .jac_diag_pair_s0      (pair),
      .diag_jac_rot_valid    (rot_valid),
      .diag_jac_rot          (rot)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // GOLDEN INTEGER MODEL
  // ---------------------------------------------------------------------------
  localparam int ITER_N = 18;
  localparam int TRIG_ITER_N = 20;

  longint alpha[TRIG_ITER_N];
  longint gain_const;
  longint start_const;

  function automatic longint round_real(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic void init_constants();
    real gain;
    gain = 1.0;
    for (int i = 0; i < TRIG_ITER_N; i++) begin
      alpha[i] = round_real($atan(2.0 ** (-i)) * (2.0 ** 22));
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
      if (i == ITER_N - 1) gain_const = round_real(gain * (2.0 ** 17));
    end
    start_const = round_real((2.0 ** 26) / gain);
  endfunction

  function automatic void cordic(input bit vectoring, input int iterations, inout longint x,
                                 inout longint y, inout longint z);
    longint x_shifted;
    longint y_shifted;
    bit     counterclockwise;
    for (int i = 0; i < iterations; i++) begin
      counterclockwise = vectoring ? (y < 0) : (z >= 0);
      x_shifted = x >>> i;
      y_shifted = y >>> i;
      if (counterclockwise) begin
        x = x - y_shifted;
        y = y + x_shifted;
        z = z - alpha[i];
      end else begin
        x = x + y_shifted;
        y = y - x_shifted;
        z = z + alpha[i];
      end
    end
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic cm_jac_rot_t golden(input cm_jac_pair_t p, output longint theta_inner);
    longint a, d, re, im, e, e_mag, bx, by, bits_or;
    bit e_neg, fold, b_zero;
    int lead, shift;
    longint e_norm, x_norm, y_norm, e_gain;
    longint x1, y1, z1, x2, y2, z2;
    longint cos_t, sin_t, z_t, cos_p, sin_p, z_p;
    longint c, s, cp, sp, product_re, product_im;
    cm_jac_rot_t result;

    a = longint'(p.a);
    d = longint'(p.d);
    re = longint'(p.b.re);
    im = longint'(p.b.im);

    // difference and half-plane fold
    e = a - d;
    e_neg = e < 0;
    e_mag = magnitude(e);
    fold = re < 0;
    bx = fold ? -re : re;
    by = fold ? -im : im;
    b_zero = (re == 0) && (im == 0);

    // shared normalization
    bits_or = e_mag | magnitude(re) | magnitude(im);
    lead = 18;
    for (int i = 0; i < 40; i++) if (bits_or[i]) lead = i;
    shift = lead - 18;
    if (shift >= 0) begin
      e_norm = e_mag >>> shift;
      x_norm = bx >>> shift;
      y_norm = by >>> shift;
    end else begin
      e_norm = e_mag <<< -shift;
      x_norm = bx <<< -shift;
      y_norm = by <<< -shift;
    end

    // phase, gain and angle
    x1 = x_norm <<< 4;
    y1 = y_norm <<< 4;
    z1 = 0;
    cordic(1'b1, ITER_N, x1, y1, z1);
    e_gain = (e_norm * gain_const) >>> 14;
    x2 = e_gain;
    y2 = x1;
    z2 = 0;
    cordic(1'b1, ITER_N, x2, y2, z2);

    // sine and cosine
    theta_inner = z2 >>> 1;
    cos_t = start_const;
    sin_t = 0;
    z_t = z2 >>> 1;
    cordic(1'b0, TRIG_ITER_N, cos_t, sin_t, z_t);
    cos_p = start_const;
    sin_p = 0;
    z_p   = z1;
    cordic(1'b0, TRIG_ITER_N, cos_p, sin_p, z_p);

    c = (cos_t + 8) >>> 4;
    s = sin_t >>> 2;
    cp = cos_p >>> 2;
    sp = sin_p >>> 2;
    product_re = s * cp;
    product_im = s * sp;
    if (e_neg != fold) begin
      product_re = -product_re;
      product_im = -product_im;
    end

    result.c = JAC_C_W'(c);
    result.g_re = JAC_C_W'((product_re + (64'sd1 <<< 25)) >>> 26);
    result.g_im = JAC_C_W'((product_im + (64'sd1 <<< 25)) >>> 26);
    if (b_zero) begin
      result.c = JAC_C_W'(1 << 22);
      result.g_re = '0;
      result.g_im = '0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // FLOAT64 CHECK
  // ---------------------------------------------------------------------------
  real worst_theta;
  real worst_phase;
  real worst_component;
  real worst_norm;
  real worst_offdiag;
  int  float_errors;
  int  exact_errors;
  int  latency_errors;
  int  checked;

  function automatic real wrap_angle(real value);
    real wrapped;
    wrapped = value;
    while (wrapped > TWO_PI / 2.0) wrapped = wrapped - TWO_PI;
    while (wrapped < -TWO_PI / 2.0) wrapped = wrapped + TWO_PI;
    return wrapped;
  endfunction

  function automatic real max_real(real first, real second);
    return (first > second) ? first : second;
  endfunction

  task automatic check_float(cm_jac_pair_t p, cm_jac_rot_t r);
    real a, d, re, im, e, b_mag, sign_e, theta, phi;
    real c_hw, g_re_hw, g_im_hw, theta_hw, phi_hw;
    real theta_error, phase_error, cos_error, sin_error, component_error, norm_error;
    real u_re, u_im, spread, offdiag_ratio;

    a = real'(p.a);
    d = real'(p.d);
    re = real'(p.b.re);
    im = real'(p.b.im);
    e = a - d;
    b_mag = $sqrt(re * re + im * im);
    sign_e = (e >= 0.0) ? 1.0 : -1.0;
    theta = $atan2(sign_e * 2.0 * b_mag, (e >= 0.0) ? e : -e) / 2.0;
    phi = $atan2(im, re);

    c_hw = real'(r.c) / Q22;
    g_re_hw = real'(r.g_re) / Q22;
    g_im_hw = real'(r.g_im) / Q22;
    theta_hw = sign_e * $atan2($sqrt(g_re_hw * g_re_hw + g_im_hw * g_im_hw), c_hw);

    theta_error = (theta_hw > theta) ? theta_hw - theta : theta - theta_hw;
    phase_error = 0.0;
    if (b_mag > 0.0 && (g_re_hw != 0.0 || g_im_hw != 0.0)) begin
      phi_hw = $atan2(sign_e * g_im_hw, sign_e * g_re_hw);
      phase_error = wrap_angle(phi_hw - phi);
      if (phase_error < 0.0) phase_error = -phase_error;
      phase_error = phase_error * ((theta >= 0.0) ? $sin(theta) : -$sin(theta));
    end
    cos_error = c_hw - $cos(theta);
    if (cos_error < 0.0) cos_error = -cos_error;
    sin_error =
        $sqrt((g_re_hw - $sin(theta) * $cos(phi)) ** 2 + (g_im_hw - $sin(theta) * $sin(phi)) ** 2);
    component_error = max_real(cos_error, sin_error);
    norm_error = c_hw * c_hw + g_re_hw * g_re_hw + g_im_hw * g_im_hw - 1.0;
    if (norm_error < 0.0) norm_error = -norm_error;

    // off-diagonal of U^H A U, c^2 b - g^2 conj(b) + c g (d - a)
    u_re = c_hw * c_hw * re - ((g_re_hw * g_re_hw - g_im_hw * g_im_hw) * re
                                + 2.0 * g_re_hw * g_im_hw * im) + c_hw * (d - a) * g_re_hw;
    u_im = c_hw * c_hw * im - (2.0 * g_re_hw * g_im_hw * re
                                - (g_re_hw * g_re_hw - g_im_hw * g_im_hw) * im) + c_hw * (d - a) * g_im_hw;
    spread = $sqrt(e * e + 4.0 * b_mag * b_mag);
    offdiag_ratio = (spread > 0.0) ? $sqrt(u_re * u_re + u_im * u_im) / spread : 0.0;

    worst_theta = max_real(worst_theta, theta_error);
    worst_phase = max_real(worst_phase, phase_error);
    worst_component = max_real(worst_component, component_error);
    worst_norm = max_real(worst_norm, norm_error);
    worst_offdiag = max_real(worst_offdiag, offdiag_ratio);

    if (theta_error > ANGLE_BOUND || phase_error > ANGLE_BOUND || component_error > ANGLE_BOUND
        || norm_error > NORM_BOUND || offdiag_ratio > OFFDIAG_BOUND) begin
      float_errors++;
      $error(
          "float check: a=%0d d=%0d b=(%0d,%0d) theta err %g phase err %g comp err %g norm err %g offdiag %g",
          p.a, p.d, p.b.re, p.b.im, theta_error, phase_error, component_error, norm_error,
          offdiag_ratio);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  cm_jac_pair_t sent_pair [$];
  longint       sent_cycle[$];

  function automatic longint cycle();
    return longint'($time) / 2;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pair_valid) begin
      sent_pair.push_back(pair);
      sent_cycle.push_back(cycle());
    end
    if (rst_n && rot_valid) begin
      if (sent_pair.size() == 0) begin
        latency_errors++;
        $error("rotation presented with no pair outstanding");
      end else begin
        cm_jac_pair_t p;
        cm_jac_rot_t  expected;
        longint       sent;
        longint       theta_inner;
        p = sent_pair.pop_front();
        sent = sent_cycle.pop_front();
        if (cycle() - sent != SPEC_LATENCY) begin
          latency_errors++;
          $error("latency %0d, expected %0d", cycle() - sent, SPEC_LATENCY);
        end
        expected = golden(p, theta_inner);
        if (rot !== expected) begin
          exact_errors++;
          $error(
              "bit mismatch: a=%0d d=%0d b=(%0d,%0d) got c=%0d g=(%0d,%0d) expected c=%0d g=(%0d,%0d)",
              p.a, p.d, p.b.re, p.b.im, rot.c, rot.g_re, rot.g_im, expected.c, expected.g_re,
              expected.g_im);
        end
        check_float(p, rot);
        checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  localparam int MIN32 = 32'sh8000_0000;
  localparam int MAX32 = 2147483647;

  task automatic send(int a, int d, int re, int im);
    pair_valid = 1'b1;
    pair.a = a;
    pair.d = d;
    pair.b.re = re;
    pair.b.im = im;
    @(negedge clk);
    pair_valid = 1'b0;
    pair = 'x;
  endtask

  function automatic int random_scaled();
    int exponent;
    int value;
    exponent = $urandom_range(31, 0);
    value = int'($urandom);
    return value >>> (31 - exponent);
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  localparam int DIRECTED_N = 27;
  localparam int NORMALIZED_PAIRS = 2400;

  int directed[DIRECTED_N][4] = '{
      '{0, 0, 0, 0},
      '{12345, -999, 0, 0},
      '{MAX32, MIN32, 0, 0},
      '{1 << 29, 1 << 29, 1 << 20, -(1 << 21)},
      '{1 << 20, 1 << 28, 1 << 24, 1 << 24},
      '{-5, 5, -3, 0},
      '{MAX32, MIN32, MIN32, MIN32},
      '{MIN32, MAX32, MAX32, MIN32},
      '{MIN32, MAX32, MIN32, MAX32},
      '{0, 0, MIN32, 0},
      '{0, 0, 0, MIN32},
      '{0, 0, 0, -1},
      '{0, 0, -1, 0},
      '{0, 0, 1, 1},
      '{0, 0, -1, -1},
      '{1, 0, 0, 1},
      '{0, 1, 1, 0},
      '{7, -9, -1, -1},
      '{MAX32, MIN32, 1, 0},
      '{MAX32, MIN32, 0, -1},
      '{MIN32, MAX32, -1, 1},
      '{1 << 30, 0, -(1 << 30), 0},
      '{0, 1 << 30, 0, 1 << 30},
      '{3, 7, MIN32, 0},
      '{10, 10, 3, -4},
      '{1 << 29, (1 << 29) + 1, 1, 0},
      '{1 << 29, (1 << 29) - 1, 0, 1}
  };

  initial begin
    int a, d, re, im;
    real amplitude, angle;

    init_constants();
    worst_theta = 0.0;
    worst_phase = 0.0;
    worst_component = 0.0;
    worst_norm = 0.0;
    worst_offdiag = 0.0;
    float_errors = 0;
    exact_errors = 0;
    latency_errors = 0;
    checked = 0;
    pair_valid = 1'b0;
    pair = 'x;
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    // directed pairs, back to back
    foreach (directed[n]) send(directed[n][0], directed[n][1], directed[n][2], directed[n][3]);
    idle(int'(SPEC_LATENCY) + 4);

    // random pairs of every scale, in bursts of four as the array feeds them
    for (int n = 0; n < RANDOM_PAIRS / 8; n++) begin
      repeat (4) send(random_scaled(), random_scaled(), random_scaled(), random_scaled());
      if ($urandom_range(3, 0) == 0) idle($urandom_range(5, 1));
    end

    // normalized Hermitian pairs: a, d >= 0 and |b|^2 <= a*d
    for (int n = 0; n < RANDOM_PAIRS / 2; n++) begin
      a = int'($urandom_range(MAX32 / 2, 0)) >>> $urandom_range(12, 0);
      d = int'($urandom_range(MAX32 / 2, 0)) >>> $urandom_range(12, 0);
      amplitude = $sqrt(real'(a) * real'(d)) * (real'($urandom_range(1000, 0)) / 1000.0);
      angle = TWO_PI * real'($urandom) / 4294967296.0;
      re = int'(amplitude * $cos(angle));
      im = int'(amplitude * $sin(angle));
      send(a, d, re, im);
    end
    idle(int'(SPEC_LATENCY) + 4);

    // reset with the pipeline full, then a pair in the first cycle after reset
    for (int n = 0; n < 20; n++) send(random_scaled(), random_scaled(), random_scaled(), 0);
    rst_n = 1'b0;
    idle(1);
    sent_pair.delete();
    sent_cycle.delete();
    idle(2);
    rst_n = 1'b1;
    send(1 << 28, 1 << 27, 1 << 26, -(1 << 25));
    repeat (8) begin
      send(random_scaled(), random_scaled(), random_scaled(), random_scaled());
    end
    idle(int'(SPEC_LATENCY) + 4);

    // Further normalized pairs after the reset
    for (int n = 0; n < NORMALIZED_PAIRS; n++) begin
      a = int'($urandom_range(MAX32 / 2, 0)) >>> $urandom_range(12, 0);
      d = int'($urandom_range(MAX32 / 2, 0)) >>> $urandom_range(12, 0);
      amplitude = $sqrt(real'(a) * real'(d)) * (real'($urandom_range(1000, 0)) / 1000.0);
      angle = TWO_PI * real'($urandom) / 4294967296.0;
      send(a, d, int'(amplitude * $cos(angle)), int'(amplitude * $sin(angle)));
    end
    idle(int'(SPEC_LATENCY) + 4);

    if (sent_pair.size() != 0) begin
      latency_errors++;
      $error("%0d pairs never came out", sent_pair.size());
    end
    $display(
        "jacobi_diag: %0d rotations checked, %0d bit mismatches, %0d float failures, %0d latency errors",
        checked, exact_errors, float_errors, latency_errors);
    $display(
        "jacobi_diag: worst theta error %g rad (2^%0.2f), phase error x sin(theta) %g, component error %g",
        worst_theta, $ln(worst_theta) / $ln(2.0), worst_phase, worst_component);
    $display("jacobi_diag: worst |norm - 1| %g (2^%0.2f), worst offdiag / spread %g (2^%0.2f)",
             worst_norm, $ln(worst_norm) / $ln(2.0), worst_offdiag, $ln(worst_offdiag) / $ln(2.0));
    if (checked < RANDOM_PAIRS) $error("only %0d rotations checked", checked);
    if (exact_errors == 0 && float_errors == 0 && latency_errors == 0 && checked >= RANDOM_PAIRS)
      $display("TEST PASSED jacobi_diag checks=%0d", checked);
    else begin
      $display("TEST FAILED jacobi_diag errors=%0d", exact_errors + float_errors + latency_errors);
      $error("jacobi_diag: FAIL");
    end
    $finish;
  end

endmodule
