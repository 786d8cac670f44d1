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
  localparam real THR_UNIT = 1.0 / 4096.0;  // threshold LSB, rad
  // An inner angle this close to the threshold is not judged in real arithmetic,
  // because the CORDIC angle may land on either side. A quarter of the threshold LSB.
  localparam real TRIP_BAND = 1.0 / 16384.0;
  localparam logic [TRK_THR_W-1:0] RESET_THRESHOLD = 715;  // about 10 degrees

  logic                         clk;
  logic                         rst_n;
  logic                         pair_valid;
  cm_jac_pair_t                 pair;
  logic                         rot_valid;
  cm_jac_rot_t                  rot;
  logic                         trip;
  logic         [TRK_THR_W-1:0] threshold;

  cm_jacobi_diag u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .jac_diag_pair_valid_s0(pair_valid),
      .jac_diag_pair_s0      (pair),
      .jac_diag_threshold    (threshold),
      .diag_jac_rot_valid    (rot_valid),
      .diag_jac_rot          (rot),
      .diag_jac_trip         (trip)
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
  // TRIP CHECKS
  // ---------------------------------------------------------------------------
  int trip_exact_errors;
  int trip_real_errors;
  int trip_excluded;
  int trips_seen;
  int trips_judged;

  // The gate in integers, with min(a, d) as written
  function automatic bit gate_of(cm_jac_pair_t p);
    longint a, d;
    a = longint'(p.a);
    d = longint'(p.d);
    return magnitude(a - d) >= ((a < d) ? a : d);
  endfunction

  // Bit-exact expectation from the integer model's inner angle
  function automatic bit exact_trip(cm_jac_pair_t p, longint theta_inner,
                                    logic [TRK_THR_W-1:0] thr);
    bit b_zero;
    b_zero = (p.b.re == 0) && (p.b.im == 0);
    return gate_of(p) && !b_zero && (magnitude(theta_inner) > (longint'(thr) <<< 10));
  endfunction

  // 0 or 1 from the angle 0.5 atan(2|b| / |a - d|) in real arithmetic, or -1 inside the band
  function automatic int real_trip(cm_jac_pair_t p, logic [TRK_THR_W-1:0] thr);
    real a, d, re, im, theta, limit;
    bit gate;
    a = real'(p.a);
    d = real'(p.d);
    re = real'(p.b.re);
    im = real'(p.b.im);
    gate = (a > d ? a - d : d - a) >= (a < d ? a : d);
    theta = 0.5 * $atan2(2.0 * $sqrt(re * re + im * im), (a > d) ? a - d : d - a);
    limit = real'(thr) * THR_UNIT;
    // b zero is the identity, an angle of exactly zero that needs no band
    if (!gate || (re == 0.0 && im == 0.0)) return 0;
    if (theta - limit < TRIP_BAND && limit - theta < TRIP_BAND) return -1;
    return (theta > limit) ? 1 : 0;
  endfunction

  task automatic check_trip(cm_jac_pair_t p, longint theta_inner, logic [TRK_THR_W-1:0] thr,
                            logic seen);
    bit exact;
    int judged;
    exact  = exact_trip(p, theta_inner, thr);
    judged = real_trip(p, thr);
    if (seen === 1'b1) trips_seen++;
    if (seen !== exact) begin
      trip_exact_errors++;
      $error("trip bit: a=%0d d=%0d b=(%0d,%0d) threshold %0d inner angle %0d, got %b expected %b",
             p.a, p.d, p.b.re, p.b.im, thr, theta_inner, seen, exact);
    end
    if (judged < 0) trip_excluded++;
    else begin
      trips_judged++;
      if (seen !== judged[0]) begin
        trip_real_errors++;
        $error(
            "trip in real arithmetic: a=%0d d=%0d b=(%0d,%0d) threshold %0d, got %b expected %0d",
            p.a, p.d, p.b.re, p.b.im, thr, seen, judged);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  cm_jac_pair_t                 sent_pair     [$];
  longint                       sent_cycle    [$];
  logic         [TRK_THR_W-1:0] sent_threshold[$];

  function automatic longint cycle();
    return longint'($time) / 2;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pair_valid) begin
      sent_pair.push_back(pair);
      sent_cycle.push_back(cycle());
      sent_threshold.push_back(threshold);
    end
    if (rst_n && rot_valid) begin
      if (sent_pair.size() == 0) begin
        latency_errors++;
        $error("rotation presented with no pair outstanding");
      end else begin
        cm_jac_pair_t                 p;
        cm_jac_rot_t                  expected;
        longint                       sent;
        longint                       theta_inner;
        logic         [TRK_THR_W-1:0] thr;
        p = sent_pair.pop_front();
        sent = sent_cycle.pop_front();
        thr = sent_threshold.pop_front();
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
        check_trip(p, theta_inner, thr, trip);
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

  // Pair whose inner angle is the threshold plus offset (rad), for b at phase phi
  task automatic send_near(int a, int d, real phi, real offset);
    real spread, b_mag;
    spread = (a > d) ? real'(a) - real'(d) : real'(d) - real'(a);
    b_mag  = 0.5 * spread * $tan(2.0 * (real'(threshold) * THR_UNIT + offset));
    send(a, d, $rtoi($floor(b_mag * $cos(phi) + 0.5)), $rtoi($floor(b_mag * $sin(phi) + 0.5)));
  endtask

  // Change the threshold only with the pipeline empty, as the array does per job
  task automatic set_threshold(int value);
    idle(int'(SPEC_LATENCY) + 2);
    threshold = TRK_THR_W'(value);
  endtask

  localparam int TRIP_CASES_N = 24;

  // {a, d, b.re, b.im, threshold, trip} with the trip from 0.5 atan(2|b| / |a - d|)
  int trip_cases[TRIP_CASES_N][6] = '{
      // 3 dB gate edges at 0.30 rad: a = 2d, a = 2d - 1, a = 2d + 1, d = 2a, d = 2a - 2
      '{
          1 << 29,
          1 << 28,
          91_800_000,
          0,
          715,
          1
      },
      '{(1 << 29) - 1, 1 << 28, 91_800_000, 0, 715, 0},
      '{(1 << 29) + 1, 1 << 28, 0, -91_800_000, 715, 1},
      '{1 << 28, 1 << 29, 91_800_000, 0, 715, 1},
      '{(1 << 28) + 1, 1 << 29, -64_900_000, 64_900_000, 715, 0},
      // a = d, so the gate is open only for a <= 0
      '{
          1 << 28,
          1 << 28,
          1 << 20,
          0,
          715,
          0
      },
      '{0, 0, 1 << 20, -(1 << 20), 715, 1},
      '{-9, -9, 0, 1, 715, 1},
      '{-9, -9, 0, 1, 4095, 0},
      // b zero
      '{
          0,
          0,
          0,
          0,
          0,
          0
      },
      '{1 << 29, 0, 0, 0, 0, 0},
      '{-5, -3, 0, 0, 0, 0},
      // negative and small diagonals: 0.64, 0.64, 0.109, 0.192, 0.192 and 0.55 rad
      '{
          -5,
          -3,
          3,
          -2,
          715,
          1
      },
      '{-3, -5, -3, 2, 715, 1},
      '{-7, 2, 0, 1, 715, 0},
      '{3, -4, 1, 1, 715, 1},
      '{-4, 3, -1, -1, 800, 0},
      '{MIN32, MIN32 + 1, 1, 0, 715, 1},
      // full scale: 0.478, 0.478 and 0.062 rad
      '{
          MAX32,
          MIN32,
          MIN32,
          MIN32,
          715,
          1
      },
      '{MAX32, MIN32, MIN32, MIN32, 2000, 0},
      '{MIN32, MAX32, 1 << 28, 0, 715, 0},
      // threshold ends: 2^-10 rad against 0 and 5 LSB, 0.615 rad against 4095 LSB
      '{
          1 << 30,
          0,
          1 << 20,
          0,
          0,
          1
      },
      '{1 << 30, 0, 1 << 20, 0, 5, 0},
      '{0, 1 << 30, 1 << 30, 1 << 30, 4095, 0}
  };

  localparam int DIRECTED_N = 27;
  localparam int SWEEP_PAIRS = 400;
  int near_thresholds[4] = '{1, 715, 2000, 3000};
  int sweep_thresholds[6] = '{0, 90, 715, 1500, 3000, 4095};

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
    trip_exact_errors = 0;
    trip_real_errors = 0;
    trip_excluded = 0;
    trips_seen = 0;
    trips_judged = 0;
    threshold = RESET_THRESHOLD;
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
    sent_threshold.delete();
    idle(2);
    rst_n = 1'b1;
    send(1 << 28, 1 << 27, 1 << 26, -(1 << 25));
    repeat (8) begin
      send(random_scaled(), random_scaled(), random_scaled(), random_scaled());
    end
    idle(int'(SPEC_LATENCY) + 4);

    // TRIP TABLE
    for (int n = 0; n < TRIP_CASES_N; n++) begin
      cm_jac_pair_t p;
      p.a = trip_cases[n][0];
      p.d = trip_cases[n][1];
      p.b.re = trip_cases[n][2];
      p.b.im = trip_cases[n][3];
      if (real_trip(p, TRK_THR_W'(trip_cases[n][4])) != trip_cases[n][5]) begin
        trip_real_errors++;
        $error("trip table row %0d: real arithmetic gives %0d, table says %0d", n, real_trip(
               p, TRK_THR_W'(trip_cases[n][4])), trip_cases[n][5]);
      end
      if (threshold != TRK_THR_W'(trip_cases[n][4])) set_threshold(trip_cases[n][4]);
      send(p.a, p.d, p.b.re, p.b.im);
    end

    // Angles half a threshold LSB either side of the threshold, gate open
    foreach (near_thresholds[t]) begin
      set_threshold(near_thresholds[t]);
      for (int k = 0; k < 8; k++) begin
        real phi;
        phi = TWO_PI * real'(k) / 8.0 + 0.3;
        send_near(1 << 27, 1 << 24, phi, 0.5 * THR_UNIT);
        send_near(1 << 27, 1 << 24, phi, -0.5 * THR_UNIT);
        send_near(1 << 23, 1 << 26, phi, 0.5 * THR_UNIT);
        send_near(1 << 23, 1 << 26, phi, -0.5 * THR_UNIT);
        send_near(-(1 << 20), 1 << 21, phi, 0.5 * THR_UNIT);
        send_near(-(1 << 20), 1 << 21, phi, -0.5 * THR_UNIT);
      end
    end

    // Normalized pairs at every threshold of the sweep
    foreach (sweep_thresholds[t]) begin
      set_threshold(sweep_thresholds[t]);
      for (int n = 0; n < SWEEP_PAIRS; n++) begin
        a = int'($urandom_range(MAX32 / 2, 0)) >>> $urandom_range(12, 0);
        d = int'($urandom_range(MAX32 / 2, 0)) >>> $urandom_range(12, 0);
        amplitude = $sqrt(real'(a) * real'(d)) * (real'($urandom_range(1000, 0)) / 1000.0);
        angle = TWO_PI * real'($urandom) / 4294967296.0;
        send(a, d, int'(amplitude * $cos(angle)), int'(amplitude * $sin(angle)));
      end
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
    $display(
        "jacobi_diag: %0d trips, %0d bit mismatches, %0d judged in reals, %0d errors, %0d in the band",
        trips_seen, trip_exact_errors, trips_judged, trip_real_errors, trip_excluded);
    if (checked < RANDOM_PAIRS) $error("only %0d rotations checked", checked);
    if (trips_seen < TRIP_CASES_N / 2 || trips_judged < RANDOM_PAIRS)
      $error("only %0d trips seen and %0d judged", trips_seen, trips_judged);
    if (exact_errors == 0 && float_errors == 0 && latency_errors == 0 && checked >= RANDOM_PAIRS
        && trip_exact_errors == 0 && trip_real_errors == 0 && trips_seen >= TRIP_CASES_N / 2
        && trips_judged >= RANDOM_PAIRS)
      $display("TEST PASSED jacobi_diag checks=%0d", checked);
    else begin
      $display("TEST FAILED jacobi_diag errors=%0d",
               exact_errors + float_errors + latency_errors + trip_exact_errors + trip_real_errors);
      $error("jacobi_diag: FAIL");
    end
    $finish;
  end

endmodule
