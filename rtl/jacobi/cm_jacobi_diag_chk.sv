// Bound assertions for the Jacobi diagonal processor.
module cm_jacobi_diag_chk #(
    parameter int unsigned DIAG_LATENCY = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 jac_diag_pair_valid_s0,
    input cm_pkg::cm_jac_cpx_t  jac_diag_pair_b_s0,
    input logic                 diag_jac_rot_valid,
    input cm_pkg::cm_jac_rot_t  diag_jac_rot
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
  logic                      pair_b_zero;

  assign pair_b_zero = jac_diag_pair_b_s0.re == '0 && jac_diag_pair_b_s0.im == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      zero_history  <= '0;
    end else begin
      valid_history <= {valid_history[DIAG_LATENCY-2:0], jac_diag_pair_valid_s0};
      zero_history  <= {zero_history[DIAG_LATENCY-2:0], jac_diag_pair_valid_s0 && pair_b_zero};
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

endmodule

bind cm_jacobi_diag cm_jacobi_diag_chk #(
    .DIAG_LATENCY(DIAG_LATENCY)
) u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .jac_diag_pair_valid_s0(jac_diag_pair_valid_s0),
    .jac_diag_pair_b_s0      (jac_diag_pair_s0.b),
    .diag_jac_rot_valid    (diag_jac_rot_valid),
    .diag_jac_rot          (diag_jac_rot)
);
