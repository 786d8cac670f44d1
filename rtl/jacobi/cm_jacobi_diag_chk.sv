// Bound assertions for the Jacobi diagonal processor.
module cm_jacobi_diag_chk #(
    parameter int unsigned DIAG_LATENCY = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 jac_diag_pair_valid_s0,
    input cm_pkg::cm_jac_pair_t jac_diag_pair_s0,
    input logic [cm_pkg::TRK_THR_W-1:0] jac_diag_threshold,
    input logic                 diag_jac_rot_valid,
    input cm_pkg::cm_jac_rot_t  diag_jac_rot,
    input logic                 diag_jac_trip
);

  import cm_pkg::*;

  localparam logic signed [JAC_C_W-1:0] ONE_C = JAC_C_W'(1 << JAC_C_FRAC);
  localparam logic signed [JAC_C_W-1:0] MAGNITUDE_MAX = JAC_C_W'(4198498);  // 1.001 in Q2.22
  localparam logic signed [JAC_C_W-1:0] MAGNITUDE_MIN = -MAGNITUDE_MAX;
  localparam logic signed [JAC_C_W-1:0] COS_MIN = JAC_C_W'(2936013);  // 0.7, below cos(pi/4)
  localparam longint NORM_ONE = 64'sd1 << (2 * JAC_C_FRAC);
  localparam longint NORM_TOLERANCE = 64'sd1 << (2 * JAC_C_FRAC - 20);

  longint norm_square;
  assign norm_square = longint'(diag_jac_rot.c) * diag_jac_rot.c
      + longint'(diag_jac_rot.g_re) * diag_jac_rot.g_re
      + longint'(diag_jac_rot.g_im) * diag_jac_rot.g_im;

  // ---------------------------------------------------------------------------
  // VALID PIPELINE
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(diag_jac_rot_valid));

  // histories of the inputs, reset like the pipeline
  logic   [DIAG_LATENCY-1:0] valid_history;
  logic   [DIAG_LATENCY-1:0] zero_history;
  logic   [DIAG_LATENCY-1:0] gate_history;
  logic                      pair_b_zero;
  logic                      pair_gate;

  // 3 dB gate in plain 64-bit arithmetic
  longint                    pair_a;
  longint                    pair_d;
  longint                    pair_spread;

  assign pair_a = longint'(jac_diag_pair_s0.a);
  assign pair_d = longint'(jac_diag_pair_s0.d);
  assign pair_spread = (pair_a > pair_d) ? pair_a - pair_d : pair_d - pair_a;
  assign pair_gate = pair_a >= 2 * pair_d || pair_d >= 2 * pair_a;
  assign pair_b_zero = jac_diag_pair_s0.b.re == '0 && jac_diag_pair_s0.b.im == '0;

  // Inner angle 0.5 atan2(2|b|, |a - d|) in real arithmetic, carried in units of 2^-30 rad
  localparam int unsigned ANGLE_FINE = 30;
  localparam real ANGLE_SCALE = 1073741824.0;  // 2^30

  real    pair_b_re;
  real    pair_b_im;
  real    pair_theta;
  longint pair_theta_fine;

  assign pair_b_re = real'(jac_diag_pair_s0.b.re);
  assign pair_b_im = real'(jac_diag_pair_s0.b.im);
  assign pair_theta = 0.5 * $atan2(2.0 * $sqrt(pair_b_re * pair_b_re + pair_b_im * pair_b_im),
                                   real'(pair_spread));
  assign pair_theta_fine = longint'(pair_theta * ANGLE_SCALE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      zero_history  <= '0;
      gate_history  <= '0;
    end else begin
      valid_history <= {valid_history[DIAG_LATENCY-2:0], jac_diag_pair_valid_s0};
      zero_history  <= {zero_history[DIAG_LATENCY-2:0], jac_diag_pair_valid_s0 && pair_b_zero};
      gate_history  <= {gate_history[DIAG_LATENCY-2:0], jac_diag_pair_valid_s0 && pair_gate};
    end
  end

  longint theta_history[DIAG_LATENCY];

  always_ff @(posedge clk) begin
    theta_history[0] <= pair_theta_fine;
    for (int unsigned stage = 1; stage < DIAG_LATENCY; stage++) begin
      theta_history[stage] <= theta_history[stage-1];
    end
  end

  // every pair comes out exactly DIAG_LATENCY cycles later, and nothing else does
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) diag_jac_rot_valid == valid_history[DIAG_LATENCY-1]);

  // ---------------------------------------------------------------------------
  // RESULT INVARIANTS
  // ---------------------------------------------------------------------------
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) diag_jac_rot_valid |-> !$isunknown(
      diag_jac_rot
  ));

  // Inner rotation only: cos(theta) stays at or above cos(pi/4)
  a_inner_angle :
  assert property (@(posedge clk) disable iff (!rst_n) diag_jac_rot_valid |-> diag_jac_rot.c >= COS_MIN);

  a_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_jac_rot_valid |-> diag_jac_rot.c <= MAGNITUDE_MAX
          && diag_jac_rot.g_re <= MAGNITUDE_MAX && diag_jac_rot.g_re >= MAGNITUDE_MIN
          && diag_jac_rot.g_im <= MAGNITUDE_MAX && diag_jac_rot.g_im >= MAGNITUDE_MIN);

  a_unit_norm :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_jac_rot_valid |-> norm_square <= NORM_ONE + NORM_TOLERANCE
          && norm_square >= NORM_ONE - NORM_TOLERANCE);

  a_zero_offdiagonal :
  assert property (@(posedge clk) disable iff (!rst_n) zero_history[DIAG_LATENCY-1] |-> diag_jac_rot.c == ONE_C
      && diag_jac_rot.g_re == '0 && diag_jac_rot.g_im == '0);

  // ---------------------------------------------------------------------------
  // TRACKING TRIP
  // ---------------------------------------------------------------------------
  a_trip_known :
  assert property (@(posedge clk) disable iff (!rst_n) diag_jac_rot_valid |-> !$isunknown(
      diag_jac_trip
  ));

  a_trip_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_jac_rot_valid && diag_jac_trip |-> gate_history[DIAG_LATENCY-1])
  else $error("trip on a pair inside the 3 dB gate");

  a_trip_zero_offdiagonal :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_history[DIAG_LATENCY-1] |-> !diag_jac_trip)
  else $error("trip on a pair with b zero");

  // The threshold is in units of 2^-12 rad. An angle near it may come out of the CORDIC on either
  // side, so only angles clear of it by 2^-15 rad are judged. That is about four times the largest
  // difference between the CORDIC angle and the real one seen over the diagonal processor tests.
  localparam int unsigned THR_FRAC = 12;
  localparam longint TRIP_MARGIN = 64'sd1 <<< (ANGLE_FINE - 15);

  longint out_theta;
  longint out_limit;
  logic   out_gated;

  assign out_theta = theta_history[DIAG_LATENCY-1];
  assign out_limit = longint'(jac_diag_threshold) <<< (ANGLE_FINE - THR_FRAC);
  assign out_gated = gate_history[DIAG_LATENCY-1] && !zero_history[DIAG_LATENCY-1];

  a_trip_over_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_jac_rot_valid && out_gated && out_theta > out_limit + TRIP_MARGIN |-> diag_jac_trip)
  else $error("no trip at an inner angle of %0d above the threshold %0d (units of 2^-30 rad)",
              $sampled(out_theta), $sampled(out_limit));

  a_no_trip_under_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_jac_rot_valid && out_theta < out_limit - TRIP_MARGIN |-> !diag_jac_trip)
  else $error("trip at an inner angle of %0d below the threshold %0d (units of 2^-30 rad)",
              $sampled(out_theta), $sampled(out_limit));

endmodule

bind cm_jacobi_diag cm_jacobi_diag_chk #(
    .DIAG_LATENCY(DIAG_LATENCY)
) u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .jac_diag_pair_valid_s0(jac_diag_pair_valid_s0),
    .jac_diag_pair_s0      (jac_diag_pair_s0),
    .jac_diag_threshold    (jac_diag_threshold),
    .diag_jac_rot_valid    (diag_jac_rot_valid),
    .diag_jac_rot          (diag_jac_rot),
    .diag_jac_trip         (diag_jac_trip)
);
