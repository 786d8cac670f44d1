// One-sided rotation of an entry pair by one 2x2 unitary, rounded and saturated.
module cm_jacobi_rot
  import cm_pkg::*;
#(
    parameter bit          ROW_SIDE = 1'b0,  // apply U^H from the left instead of U from the right
    parameter int unsigned INDEX_W  = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      in_valid_s0,   // operands are registered inside
    input  logic        [INDEX_W-1:0] in_tag_s0,
    input  cm_jac_cpx_t               in_x0_s0,
    input  cm_jac_cpx_t               in_x1_s0,
    input  cm_jac_rot_t               in_rot_s0,
    output logic                      out_valid_s4,
    output logic        [INDEX_W-1:0] out_tag_s4,
    output cm_jac_cpx_t               out_y0_s4,
    output cm_jac_cpx_t               out_y1_s4
);

  localparam int unsigned PROD_W = JAC_A_W + JAC_C_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (JAC_C_FRAC - 1);

  // Product indices
  localparam int unsigned C_X0_RE = 0;
  localparam int unsigned C_X0_IM = 1;
  localparam int unsigned C_X1_RE = 2;
  localparam int unsigned C_X1_IM = 3;
  localparam int unsigned GR_X1_RE = 4;
  localparam int unsigned GI_X1_IM = 5;
  localparam int unsigned GR_X1_IM = 6;
  localparam int unsigned GI_X1_RE = 7;
  localparam int unsigned GR_X0_RE = 8;
  localparam int unsigned GI_X0_IM = 9;
  localparam int unsigned GR_X0_IM = 10;
  localparam int unsigned GI_X0_RE = 11;
  localparam int unsigned N_PROD = 12;

  logic                      valid_s1;
  logic                      valid_s2;
  logic                      valid_s3;
  logic        [INDEX_W-1:0] tag_s1;
  logic        [INDEX_W-1:0] tag_s2;
  logic        [INDEX_W-1:0] tag_s3;
  logic signed [JAC_A_W-1:0] mul_x    [N_PROD];
  logic signed [JAC_C_W-1:0] mul_k    [N_PROD];
  logic signed [ PROD_W-1:0] prod_s3  [N_PROD];
  logic signed [  SUM_W-1:0] prod_ext [N_PROD];
  logic signed [  SUM_W-1:0] y0_re_d;
  logic signed [  SUM_W-1:0] y0_im_d;
  logic signed [  SUM_W-1:0] y1_re_d;
  logic signed [  SUM_W-1:0] y1_im_d;
  logic signed [  SUM_W-1:0] y0_re_s4;
  logic signed [  SUM_W-1:0] y0_im_s4;
  logic signed [  SUM_W-1:0] y1_re_s4;
  logic signed [  SUM_W-1:0] y1_im_s4;

  // VALID AND TAG PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      valid_s2     <= 1'b0;
      valid_s3     <= 1'b0;
      out_valid_s4 <= 1'b0;
    end else begin
      valid_s1     <= in_valid_s0 & ~flush;
      valid_s2     <= valid_s1 & ~flush;
      valid_s3     <= valid_s2 & ~flush;
      out_valid_s4 <= valid_s3 & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_s0) tag_s1 <= in_tag_s0;
    if (valid_s1) tag_s2 <= tag_s1;
    if (valid_s2) tag_s3 <= tag_s2;
    if (valid_s3) out_tag_s4 <= tag_s3;
  end

  // PRODUCTS
  always_comb begin
    mul_x[C_X0_RE]  = in_x0_s0.re;
    mul_k[C_X0_RE]  = in_rot_s0.c;
    mul_x[C_X0_IM]  = in_x0_s0.im;
    mul_k[C_X0_IM]  = in_rot_s0.c;
    mul_x[C_X1_RE]  = in_x1_s0.re;
    mul_k[C_X1_RE]  = in_rot_s0.c;
    mul_x[C_X1_IM]  = in_x1_s0.im;
    mul_k[C_X1_IM]  = in_rot_s0.c;
    mul_x[GR_X1_RE] = in_x1_s0.re;
    mul_k[GR_X1_RE] = in_rot_s0.g_re;
    mul_x[GI_X1_IM] = in_x1_s0.im;
    mul_k[GI_X1_IM] = in_rot_s0.g_im;
    mul_x[GR_X1_IM] = in_x1_s0.im;
    mul_k[GR_X1_IM] = in_rot_s0.g_re;
    mul_x[GI_X1_RE] = in_x1_s0.re;
    mul_k[GI_X1_RE] = in_rot_s0.g_im;
    mul_x[GR_X0_RE] = in_x0_s0.re;
    mul_k[GR_X0_RE] = in_rot_s0.g_re;
    mul_x[GI_X0_IM] = in_x0_s0.im;
    mul_k[GI_X0_IM] = in_rot_s0.g_im;
    mul_x[GR_X0_IM] = in_x0_s0.im;
    mul_k[GR_X0_IM] = in_rot_s0.g_re;
    mul_x[GI_X0_RE] = in_x0_s0.re;
    mul_k[GI_X0_RE] = in_rot_s0.g_im;
  end

  for (genvar i = 0; i < N_PROD; i++) begin : g_mul
    cm_jacobi_rot_mul u_mul (
        .clk  (clk),
        .en_s0(in_valid_s0),
        .en_s1(valid_s1),
        .en_s2(valid_s2),
        .x_s0 (mul_x[i]),
        .k_s0 (mul_k[i]),
        .p_s3 (prod_s3[i])
    );
    assign prod_ext[i] = SUM_W'(prod_s3[i]);
  end

  // SUMS WITH ROUNDING CONSTANT
  // The right-side unit forms c*x0 + conj(g)*x1 and c*x1 - g*x0. The left-side
  // unit forms c*x0 + g*x1 and c*x1 - conj(g)*x0, so only the g.im terms flip.
  if (ROW_SIDE) begin : g_row
    assign y0_re_d = prod_ext[C_X0_RE] + prod_ext[GR_X1_RE] - prod_ext[GI_X1_IM] + ROUND_HALF;
    assign y0_im_d = prod_ext[C_X0_IM] + prod_ext[GR_X1_IM] + prod_ext[GI_X1_RE] + ROUND_HALF;
    assign y1_re_d = prod_ext[C_X1_RE] - prod_ext[GR_X0_RE] - prod_ext[GI_X0_IM] + ROUND_HALF;
    assign y1_im_d = prod_ext[C_X1_IM] - prod_ext[GR_X0_IM] + prod_ext[GI_X0_RE] + ROUND_HALF;
  end else begin : g_col
    assign y0_re_d = prod_ext[C_X0_RE] + prod_ext[GR_X1_RE] + prod_ext[GI_X1_IM] + ROUND_HALF;
    assign y0_im_d = prod_ext[C_X0_IM] + prod_ext[GR_X1_IM] - prod_ext[GI_X1_RE] + ROUND_HALF;
    assign y1_re_d = prod_ext[C_X1_RE] - prod_ext[GR_X0_RE] + prod_ext[GI_X0_IM] + ROUND_HALF;
    assign y1_im_d = prod_ext[C_X1_IM] - prod_ext[GR_X0_IM] - prod_ext[GI_X0_RE] + ROUND_HALF;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      y0_re_s4 <= y0_re_d;
      y0_im_s4 <= y0_im_d;
      y1_re_s4 <= y1_re_d;
      y1_im_s4 <= y1_im_d;
    end
  end

  // SHIFT AND SATURATE
  localparam int unsigned TOP = JAC_C_FRAC + JAC_A_W - 1;

  function automatic logic signed [JAC_A_W-1:0] round_sat(input logic signed [SUM_W-1:0] sum);
    logic signed [JAC_A_W-1:0] result;
    if (sum[SUM_W-1:TOP] == '0 || sum[SUM_W-1:TOP] == '1) begin
      result = sum[TOP:JAC_C_FRAC];
    end else if (sum[SUM_W-1]) begin
      result = {1'b1, {(JAC_A_W - 1) {1'b0}}};
    end else begin
      result = {1'b0, {(JAC_A_W - 1) {1'b1}}};
    end
    return result;
  endfunction

  assign out_y0_s4.re = round_sat(y0_re_s4);
  assign out_y0_s4.im = round_sat(y0_im_s4);
  assign out_y1_s4.re = round_sat(y1_re_s4);
  assign out_y1_s4.im = round_sat(y1_im_s4);

  // Rounding bits below the binary point are dropped by the shift.
  logic unused_low;
  assign unused_low = ^{y0_re_s4[JAC_C_FRAC-1:0], y0_im_s4[JAC_C_FRAC-1:0],
                        y1_re_s4[JAC_C_FRAC-1:0], y1_im_s4[JAC_C_FRAC-1:0]};

endmodule
