// Signed 32 x 24 product with registered operands, split over two pipeline stages.
module cm_jacobi_rot_mul
  import cm_pkg::*;
(
    input  logic                              clk,
    input  logic                              en_s0,  // capture operands
    input  logic                              en_s1,  // capture partial products
    input  logic                              en_s2,  // capture full product
    input  logic signed [        JAC_A_W-1:0] x_s0,
    input  logic signed [        JAC_C_W-1:0] k_s0,
    output logic signed [JAC_A_W+JAC_C_W-1:0] p_s3
);

  localparam int unsigned X_HALF = JAC_A_W / 2;
  localparam int unsigned K_HALF = JAC_C_W / 2;
  localparam int unsigned PROD_W = JAC_A_W + JAC_C_W;
  localparam int unsigned PART_W = X_HALF + K_HALF + 2;

  logic signed [JAC_A_W-1:0] x_s1;
  logic signed [JAC_C_W-1:0] k_s1;
  logic signed [ PART_W-1:0] hh_d;
  logic signed [ PART_W-1:0] hl_d;
  logic signed [ PART_W-1:0] lh_d;
  logic signed [ PART_W-1:0] ll_d;
  logic signed [ PART_W-1:0] hh_s2;
  logic signed [ PART_W-1:0] hl_s2;
  logic signed [ PART_W-1:0] lh_s2;
  logic signed [ PART_W-1:0] ll_s2;
  logic signed [ PROD_W-1:0] outer_d;

  // OPERANDS
  // Every multiplier keeps its own operand copy, so that no operand bit drives
  // the recoding of several multipliers through a long buffer tree.
  always_ff @(posedge clk) begin
    if (en_s0) begin
      x_s1 <= x_s0;
      k_s1 <= k_s0;
    end
  end

  // QUARTER PRODUCTS
  // Low halves are zero-extended, so each multiplier stays 16 x 12. A whole
  // 16 x 24 product missed the slow-corner period.
  assign hh_d = PART_W'($signed(x_s1[JAC_A_W-1:X_HALF]) * $signed(k_s1[JAC_C_W-1:K_HALF]));
  assign hl_d = PART_W'($signed(x_s1[JAC_A_W-1:X_HALF]) * $signed({1'b0, k_s1[K_HALF-1:0]}));
  assign lh_d = PART_W'($signed({1'b0, x_s1[X_HALF-1:0]}) * $signed(k_s1[JAC_C_W-1:K_HALF]));
  assign ll_d = PART_W'($signed({1'b0, x_s1[X_HALF-1:0]}) * $signed({1'b0, k_s1[K_HALF-1:0]}));

  always_ff @(posedge clk) begin
    if (en_s1) begin
      hh_s2 <= hh_d;
      hl_s2 <= hl_d;
      lh_s2 <= lh_d;
      ll_s2 <= ll_d;
    end
  end

  // RECOMBINE
  // The unsigned low product fits below the high one, so the two are joined
  // rather than added. The cross products start at bit K_HALF, so the bits
  // below it pass straight through, and the three upper parts are reduced to
  // two by one carry-save level ahead of a carry-select adder.
  localparam int unsigned TOP_W = PROD_W - K_HALF;

  logic [PROD_W-1:0] high_cross;
  logic [PROD_W-1:0] low_cross;
  logic [ TOP_W-1:0] save_sum;
  logic [ TOP_W-1:0] save_carry;
  logic [ TOP_W-1:0] top_d;

  assign outer_d    = {hh_s2[X_HALF+K_HALF-1:0], ll_s2[X_HALF+K_HALF-1:0]};
  assign high_cross = PROD_W'(hl_s2) <<< X_HALF;
  assign low_cross  = PROD_W'(lh_s2) <<< K_HALF;

  always_comb begin
    logic [TOP_W-1:0] first;
    logic [TOP_W-1:0] second;
    logic [TOP_W-1:0] third;
    first      = outer_d[PROD_W-1:K_HALF];
    second     = high_cross[PROD_W-1:K_HALF];
    third      = low_cross[PROD_W-1:K_HALF];
    save_sum   = first ^ second ^ third;
    save_carry = ((first & second) | (first & third) | (second & third)) << 1;
  end

  cm_add_select #(
      .WIDTH(TOP_W)
  ) u_top_add (
      .a       (save_sum),
      .b       (save_carry),
      .carry_in(1'b0),
      .sum     (top_d)
  );

  always_ff @(posedge clk) begin
    if (en_s2) begin
      p_s3 <= {top_d, outer_d[K_HALF-1:0]};
    end
  end

  // Bits below K_HALF of the cross products are zero by the shifts.
  logic unused_cross;
  assign unused_cross = ^{high_cross[K_HALF-1:0], low_cross[K_HALF-1:0]};

  // The partial products carry two guard bits, which are signs or zeros here.
  logic unused_guard;
  assign unused_guard = ^{hh_s2[PART_W-1-:2], ll_s2[PART_W-1-:2]};

endmodule
