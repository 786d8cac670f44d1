// Jacobi diagonal processor: rotation of one Hermitian 2x2 pair by pipelined CORDIC.
module cm_jacobi_diag #(
    parameter int unsigned DIAG_LATENCY = 32
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         jac_diag_pair_valid_s0,
    input  cm_pkg::cm_jac_pair_t                         jac_diag_pair_s0,
    output logic                                         diag_jac_rot_valid,
    output cm_pkg::cm_jac_rot_t                          diag_jac_rot
);

  import cm_pkg::*;

  // ---------------------------------------------------------------------------
  // WIDTHS AND CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned NORM_W = 20;  // normalized operands, magnitude below 2^19
  localparam int unsigned NORM_LEAD = 18;  // leading-one position after normalization
  localparam int unsigned GUARD = 4;  // fraction bits added in front of the phase CORDIC
  localparam int unsigned PHASE_W = 26;
  localparam int unsigned ANGLE_CORDIC_W = 27;
  localparam int unsigned TRIG_W = 28;  // sine and cosine, units of 2^-26
  localparam int unsigned Z_W = 24;
  localparam int unsigned Z_FRAC = 22;
  localparam int unsigned ITER_N = 18;  // phase and angle CORDICs
  localparam int unsigned TRIG_ITER_N = 20;  // sine and cosine CORDICs
  localparam int unsigned ITERS_PER_STAGE = 2;
  localparam int unsigned CORDIC_STAGES = ITER_N / ITERS_PER_STAGE;
  localparam int unsigned TRIG_STAGES = TRIG_ITER_N / ITERS_PER_STAGE;
  localparam int unsigned GAIN_W = 24;  // E = |a-d| times the CORDIC gain
  localparam int unsigned PRODUCT_SPLIT = 13;
  localparam int unsigned ROUND_W = 26;  // s, cos(phi), sin(phi) in units of 2^-24

  localparam logic [17:0] GAIN_CONST = 18'd215844;  // CORDIC gain at 2^-17
  localparam logic signed [TRIG_W-1:0] START_CONST = TRIG_W'(40752055);  // 2^26 over the gain
  localparam logic signed [JAC_C_W-1:0] ONE_C = JAC_C_W'(1 << JAC_C_FRAC);

  // front end, three CORDIC segments, partial products, sums
  localparam int unsigned LATENCY_BUILT = 2 + 2 * CORDIC_STAGES + TRIG_STAGES + 2;

  if (DIAG_LATENCY != LATENCY_BUILT) begin : g_bad_latency
    $error("cm_jacobi_diag: DIAG_LATENCY must be %0d", LATENCY_BUILT);
  end

  typedef struct packed {
    logic e_neg;   // a < d
    logic fold;    // b rotated by pi into the right half-plane
    logic b_zero;
  } side_flags_t;

  // ---------------------------------------------------------------------------
  // STAGE 1: DIFFERENCE AND HALF-PLANE FOLD
  // ---------------------------------------------------------------------------
  logic signed [  JAC_A_W:0] a_wide;
  logic signed [  JAC_A_W:0] d_wide;
  logic signed [  JAC_A_W:0] diff_forward;
  logic        [JAC_A_W-1:0] diff_reverse;  // d - a, exact when a < d
  logic signed [  JAC_A_W:0] re_wide;
  logic signed [  JAC_A_W:0] im_wide;
  logic signed [  JAC_A_W:0] bx_next;
  logic signed [  JAC_A_W:0] by_next;
  logic        [JAC_A_W-1:0] im_abs;
  logic        [JAC_A_W-1:0] e_mag_next;

  assign a_wide = $signed({jac_diag_pair_s0.a[JAC_A_W-1], jac_diag_pair_s0.a});
  assign d_wide = $signed({jac_diag_pair_s0.d[JAC_A_W-1], jac_diag_pair_s0.d});
  assign diff_forward = a_wide - d_wide;
  assign diff_reverse = jac_diag_pair_s0.d - jac_diag_pair_s0.a;
  assign re_wide = $signed({jac_diag_pair_s0.b.re[JAC_A_W-1], jac_diag_pair_s0.b.re});
  assign im_wide = $signed({jac_diag_pair_s0.b.im[JAC_A_W-1], jac_diag_pair_s0.b.im});
  assign bx_next = re_wide[JAC_A_W] ? -re_wide : re_wide;
  assign by_next = re_wide[JAC_A_W] ? -im_wide : im_wide;
  assign im_abs = jac_diag_pair_s0.b.im[JAC_A_W-1] ? -jac_diag_pair_s0.b.im : jac_diag_pair_s0.b.im;
  assign e_mag_next = diff_forward[JAC_A_W] ? diff_reverse : diff_forward[JAC_A_W-1:0];

  logic                      valid_s1;
  side_flags_t               flags_s1;
  logic        [JAC_A_W-1:0] e_mag_s1;
  logic signed [  JAC_A_W:0] bx_s1;
  logic signed [  JAC_A_W:0] by_s1;
  logic        [JAC_A_W-1:0] mag_or_s1;  // OR of |a-d|, |b.re| and |b.im|

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= jac_diag_pair_valid_s0;
  end

  always_ff @(posedge clk) begin
    if (jac_diag_pair_valid_s0) begin
      flags_s1.e_neg <= diff_forward[JAC_A_W];
      flags_s1.fold <= re_wide[JAC_A_W];
      flags_s1.b_zero <= (jac_diag_pair_s0.b.re == '0) && (jac_diag_pair_s0.b.im == '0);
      e_mag_s1 <= e_mag_next;
      bx_s1 <= bx_next;
      by_s1 <= by_next;
      mag_or_s1 <= e_mag_next | bx_next[JAC_A_W-1:0] | im_abs;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: SHARED NORMALIZATION
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] leading_one(input logic [JAC_A_W-1:0] value);
    logic [4:0] position;
    position = 5'(NORM_LEAD);
    for (int unsigned bit_index = 0; bit_index < JAC_A_W; bit_index++) begin
      if (value[bit_index]) position = 5'(bit_index);
    end
    return position;
  endfunction

  logic        [       4:0] lead_s1;
  logic signed [NORM_W-1:0] e_funnel;
  logic signed [NORM_W-1:0] bx_funnel;
  logic signed [NORM_W-1:0] by_funnel;

  // A single arithmetic right shift of (v << 18) by the leading-one index gives
  // floor(v * 2^(18 - L)), so left and right normalization share one shifter.
  assign lead_s1   = leading_one(mag_or_s1);
  assign e_funnel  = NORM_W'($signed({1'b0, e_mag_s1, NORM_LEAD'(0)}) >>> lead_s1);
  assign bx_funnel = NORM_W'($signed({bx_s1, NORM_LEAD'(0)}) >>> lead_s1);
  assign by_funnel = NORM_W'($signed({by_s1, NORM_LEAD'(0)}) >>> lead_s1);

  logic                     valid_s2;
  side_flags_t              flags_s2;
  logic signed [NORM_W-1:0] e_norm_s2;
  logic signed [NORM_W-1:0] bx_norm_s2;
  logic signed [NORM_W-1:0] by_norm_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      flags_s2   <= flags_s1;
      e_norm_s2  <= e_funnel;
      bx_norm_s2 <= bx_funnel;
      by_norm_s2 <= by_funnel;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 3 TO 11: PHASE CORDIC AND GAIN MULTIPLY
  // ---------------------------------------------------------------------------
  typedef struct packed {
    side_flags_t       flags;
    logic [GAIN_W-1:0] e_gain;
  } phase_side_t;

  logic [GAIN_W-1:0] gain_next;
  assign gain_next = GAIN_W'(((NORM_W + 18)'(e_norm_s2) * (NORM_W + 18)'(GAIN_CONST)) >> 14);

  logic                      phase_valid[CORDIC_STAGES+1];
  logic signed [PHASE_W-1:0] phase_x    [CORDIC_STAGES+1];
  logic signed [PHASE_W-1:0] phase_y    [CORDIC_STAGES+1];
  logic signed [    Z_W-1:0] phase_z    [CORDIC_STAGES+1];
  phase_side_t               phase_side [CORDIC_STAGES+1];

  assign phase_valid[0] = valid_s2;
  assign phase_x[0] = PHASE_W'(bx_norm_s2) <<< GUARD;
  assign phase_y[0] = PHASE_W'(by_norm_s2) <<< GUARD;
  assign phase_z[0] = '0;
  assign phase_side[0].flags = flags_s2;
  assign phase_side[0].e_gain = gain_next;

  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_phase
    cm_cordic_stage #(
        .DATA_W    (PHASE_W),
        .ANGLE_W   (Z_W),
        .ANGLE_FRAC(Z_FRAC),
        .FIRST_ITER(ITERS_PER_STAGE * stage),
        .ITERS     (ITERS_PER_STAGE),
        .VECTORING (1'b1)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (phase_valid[stage]),
        .in_x     (phase_x[stage]),
        .in_y     (phase_y[stage]),
        .in_z     (phase_z[stage]),
        .out_valid(phase_valid[stage+1]),
        .out_x    (phase_x[stage+1]),
        .out_y    (phase_y[stage+1]),
        .out_z    (phase_z[stage+1])
    );

    always_ff @(posedge clk) begin
      if (phase_valid[stage]) phase_side[stage+1] <= phase_side[stage];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 12 TO 20: ANGLE CORDIC
  // ---------------------------------------------------------------------------
  typedef struct packed {
    side_flags_t           flags;
    logic signed [Z_W-1:0] phase;
  } angle_side_t;

  logic                             angle_valid[CORDIC_STAGES+1];
  logic signed [ANGLE_CORDIC_W-1:0] angle_x    [CORDIC_STAGES+1];
  logic signed [ANGLE_CORDIC_W-1:0] angle_y    [CORDIC_STAGES+1];
  logic signed [           Z_W-1:0] angle_z    [CORDIC_STAGES+1];
  angle_side_t                      angle_side [CORDIC_STAGES+1];

  assign angle_valid[0] = phase_valid[CORDIC_STAGES];
  assign angle_x[0] = ANGLE_CORDIC_W'(phase_side[CORDIC_STAGES].e_gain);
  assign angle_y[0] = ANGLE_CORDIC_W'(phase_x[CORDIC_STAGES]);
  assign angle_z[0] = '0;
  assign angle_side[0].flags = phase_side[CORDIC_STAGES].flags;
  assign angle_side[0].phase = phase_z[CORDIC_STAGES];

  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_angle
    cm_cordic_stage #(
        .DATA_W    (ANGLE_CORDIC_W),
        .ANGLE_W   (Z_W),
        .ANGLE_FRAC(Z_FRAC),
        .FIRST_ITER(ITERS_PER_STAGE * stage),
        .ITERS     (ITERS_PER_STAGE),
        .VECTORING (1'b1)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (angle_valid[stage]),
        .in_x     (angle_x[stage]),
        .in_y     (angle_y[stage]),
        .in_z     (angle_z[stage]),
        .out_valid(angle_valid[stage+1]),
        .out_x    (angle_x[stage+1]),
        .out_y    (angle_y[stage+1]),
        .out_z    (angle_z[stage+1])
    );

    always_ff @(posedge clk) begin
      if (angle_valid[stage]) angle_side[stage+1] <= angle_side[stage];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 21 TO 30: THETA AND PHI SINE AND COSINE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic e_neg;
    logic fold;
    logic b_zero;
  } trig_flags_t;

  logic                     trig_valid[TRIG_STAGES+1];
  logic signed [TRIG_W-1:0] theta_x   [TRIG_STAGES+1];
  logic signed [TRIG_W-1:0] theta_y   [TRIG_STAGES+1];
  logic signed [   Z_W-1:0] theta_z   [TRIG_STAGES+1];
  logic signed [TRIG_W-1:0] phi_x     [TRIG_STAGES+1];
  logic signed [TRIG_W-1:0] phi_y     [TRIG_STAGES+1];
  logic signed [   Z_W-1:0] phi_z     [TRIG_STAGES+1];
  trig_flags_t              trig_flags[TRIG_STAGES+1];

  assign trig_valid[0] = angle_valid[CORDIC_STAGES];
  assign theta_x[0] = START_CONST;
  assign theta_y[0] = '0;
  assign theta_z[0] = angle_z[CORDIC_STAGES] >>> 1;
  assign phi_x[0] = START_CONST;
  assign phi_y[0] = '0;
  assign phi_z[0] = angle_side[CORDIC_STAGES].phase;

  assign trig_flags[0].e_neg = angle_side[CORDIC_STAGES].flags.e_neg;
  assign trig_flags[0].fold = angle_side[CORDIC_STAGES].flags.fold;
  assign trig_flags[0].b_zero = angle_side[CORDIC_STAGES].flags.b_zero;

  for (genvar stage = 0; stage < TRIG_STAGES; stage++) begin : g_trig
    logic phi_valid_unused;

    cm_cordic_stage #(
        .DATA_W    (TRIG_W),
        .ANGLE_W   (Z_W),
        .ANGLE_FRAC(Z_FRAC),
        .FIRST_ITER(ITERS_PER_STAGE * stage),
        .ITERS     (ITERS_PER_STAGE),
        .VECTORING (1'b0)
    ) u_theta (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (trig_valid[stage]),
        .in_x     (theta_x[stage]),
        .in_y     (theta_y[stage]),
        .in_z     (theta_z[stage]),
        .out_valid(trig_valid[stage+1]),
        .out_x    (theta_x[stage+1]),
        .out_y    (theta_y[stage+1]),
        .out_z    (theta_z[stage+1])
    );

    cm_cordic_stage #(
        .DATA_W    (TRIG_W),
        .ANGLE_W   (Z_W),
        .ANGLE_FRAC(Z_FRAC),
        .FIRST_ITER(ITERS_PER_STAGE * stage),
        .ITERS     (ITERS_PER_STAGE),
        .VECTORING (1'b0)
    ) u_phi (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (trig_valid[stage]),
        .in_x     (phi_x[stage]),
        .in_y     (phi_y[stage]),
        .in_z     (phi_z[stage]),
        .out_valid(phi_valid_unused),
        .out_x    (phi_x[stage+1]),
        .out_y    (phi_y[stage+1]),
        .out_z    (phi_z[stage+1])
    );

    always_ff @(posedge clk) begin
      if (trig_valid[stage]) trig_flags[stage+1] <= trig_flags[stage];
    end
  end

  // residuals of the finished CORDICs
  logic diag_unused;
  assign diag_unused = ^{phase_y[CORDIC_STAGES], angle_x[CORDIC_STAGES], angle_y[CORDIC_STAGES],
                         theta_z[TRIG_STAGES], phi_z[TRIG_STAGES]};

  // ---------------------------------------------------------------------------
  // STAGE 31: ROUNDING AND QUARTER PRODUCTS
  // ---------------------------------------------------------------------------
  // Both factors of the 26x26 products are split at bit 13, so every multiplier
  // is at most 14x14 and its carry chain fits one cycle. The low halves are
  // zero-extended. The sine and cosine are truncated to 2^-24, so no adder sits
  // in front of the multipliers.
  localparam int unsigned QUARTER_W = 2 * PRODUCT_SPLIT + 2;
  localparam logic signed [TRIG_W-1:0] HALF_C = TRIG_W'(8);  // half a unit of 2^-22

  typedef struct packed {
    logic signed [QUARTER_W-1:0] hh;
    logic signed [QUARTER_W-1:0] hl;  // high half of sin(theta), low half of the other
    logic signed [QUARTER_W-1:0] lh;
    logic signed [QUARTER_W-1:0] ll;
  } quarters_t;

  function automatic quarters_t quarter_products(input logic signed [ROUND_W-1:0] left,
                                                 input logic signed [ROUND_W-1:0] right);
    quarters_t result;
    result.hh = QUARTER_W
        '($signed(left[ROUND_W-1:PRODUCT_SPLIT]) * $signed(right[ROUND_W-1:PRODUCT_SPLIT]));
    result.hl = QUARTER_W
        '($signed(left[ROUND_W-1:PRODUCT_SPLIT]) * $signed({1'b0, right[PRODUCT_SPLIT-1:0]}));
    result.lh = QUARTER_W
        '($signed({1'b0, left[PRODUCT_SPLIT-1:0]}) * $signed(right[ROUND_W-1:PRODUCT_SPLIT]));
    result.ll = QUARTER_W
        '($signed({1'b0, left[PRODUCT_SPLIT-1:0]}) * $signed({1'b0, right[PRODUCT_SPLIT-1:0]}));
    return result;
  endfunction

  logic                      trig_done_valid;
  trig_flags_t               trig_done_flags;
  logic signed [ROUND_W-1:0] sin_theta_trunc;
  logic signed [ROUND_W-1:0] cos_phi_trunc;
  logic signed [ROUND_W-1:0] sin_phi_trunc;
  logic signed [JAC_C_W-1:0] cos_theta_round;

  assign trig_done_valid = trig_valid[TRIG_STAGES];
  assign trig_done_flags = trig_flags[TRIG_STAGES];
  assign sin_theta_trunc = ROUND_W'(theta_y[TRIG_STAGES] >>> 2);
  assign cos_phi_trunc   = ROUND_W'(phi_x[TRIG_STAGES] >>> 2);
  assign sin_phi_trunc   = ROUND_W'(phi_y[TRIG_STAGES] >>> 2);
  assign cos_theta_round = JAC_C_W'((theta_x[TRIG_STAGES] + HALF_C) >>> 4);

  logic                      valid_s31;
  logic                      b_zero_s31;
  logic                      negate_s31;  // a < d or b folded, not both
  logic signed [JAC_C_W-1:0] cos_theta_s31;
  quarters_t                 re_s31;
  quarters_t                 im_s31;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s31 <= 1'b0;
    else valid_s31 <= trig_done_valid;
  end

  always_ff @(posedge clk) begin
    if (trig_done_valid) begin
      b_zero_s31 <= trig_done_flags.b_zero;
      negate_s31 <= trig_done_flags.e_neg ^ trig_done_flags.fold;
      cos_theta_s31 <= cos_theta_round;
      re_s31 <= quarter_products(sin_theta_trunc, cos_phi_trunc);
      im_s31 <= quarter_products(sin_theta_trunc, sin_phi_trunc);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 32: PRODUCT SUMS AND OUTPUT
  // ---------------------------------------------------------------------------
  // The low quarter is unsigned and fits below the high one, so the two are
  // joined rather than added. A negated product is summed as
  // -(outer + hl + lh) = ~outer + ~hl + ~lh + 3, so the sign costs inverters and
  // a constant. Two carry-save levels leave one carry-select adder.
  localparam int unsigned SUM_W = ROUND_W * 2;
  localparam int unsigned SUM_SHIFT = 2 * (ROUND_W - 2) - JAC_C_FRAC;
  localparam logic signed [SUM_W-1:0] HALF_G = SUM_W'(1) <<< (SUM_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] HALF_G_NEGATED = HALF_G + SUM_W'(3);

  logic signed [  SUM_W-1:0] sum_constant;
  logic signed [JAC_C_W-1:0] g_round      [2];

  assign sum_constant = negate_s31 ? HALF_G_NEGATED : HALF_G;

  for (genvar part = 0; part < 2; part++) begin : g_sum
    quarters_t             quarters;
    logic      [SUM_W-1:0] outer_term;
    logic      [SUM_W-1:0] hl_term;
    logic      [SUM_W-1:0] lh_term;
    logic      [SUM_W-1:0] first_sum;
    logic      [SUM_W-1:0] first_carry;
    logic      [SUM_W-1:0] second_sum;
    logic      [SUM_W-1:0] second_carry;
    logic      [SUM_W-1:0] total;

    assign quarters = (part == 0) ? re_s31 : im_s31;
    assign outer_term = {SUM_W{negate_s31}} ^ {quarters.hh[SUM_W-2*PRODUCT_SPLIT-1:0],
                                               quarters.ll[2*PRODUCT_SPLIT-1:0]};
    assign hl_term = {SUM_W{negate_s31}} ^ (SUM_W'(quarters.hl) <<< PRODUCT_SPLIT);
    assign lh_term = {SUM_W{negate_s31}} ^ (SUM_W'(quarters.lh) <<< PRODUCT_SPLIT);
    assign first_sum = outer_term ^ hl_term ^ lh_term;
    assign first_carry = ((outer_term & hl_term) | (outer_term & lh_term) | (hl_term & lh_term)) << 1;
    assign second_sum = first_sum ^ first_carry ^ sum_constant;
    assign second_carry = ((first_sum & first_carry) | (first_sum & sum_constant) |
                           (first_carry & sum_constant)) << 1;

    cm_add_select #(
        .WIDTH(SUM_W)
    ) u_add (
        .a       (second_sum),
        .b       (second_carry),
        .carry_in(1'b0),
        .sum     (total)
    );

    assign g_round[part] = JAC_C_W'($signed(total) >>> SUM_SHIFT);
  end

  // The top bits of the high quarter and of the low quarter are sign or zero copies.
  logic unused_quarters;
  assign unused_quarters = ^{re_s31.hh[QUARTER_W-1-:2], re_s31.ll[QUARTER_W-1-:2],
                             im_s31.hh[QUARTER_W-1-:2], im_s31.ll[QUARTER_W-1-:2]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) diag_jac_rot_valid <= 1'b0;
    else diag_jac_rot_valid <= valid_s31;
  end

  always_ff @(posedge clk) begin
    if (valid_s31) begin
      if (b_zero_s31) begin
        diag_jac_rot.c <= ONE_C;
        diag_jac_rot.g_re <= '0;
        diag_jac_rot.g_im <= '0;
      end else begin
        diag_jac_rot.c <= cos_theta_s31;
        diag_jac_rot.g_re <= g_round[0];
        diag_jac_rot.g_im <= g_round[1];
      end
    end
  end

endmodule
