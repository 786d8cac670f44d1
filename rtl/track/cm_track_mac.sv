// One complex multiply-accumulator of the tracking transform with its rounding stage.
module cm_track_mac
  import cm_pkg::*;
#(
    localparam int unsigned A_W = JAC_V_W + 1,
    localparam int unsigned B_W = TRK_T_W
) (
    input  logic                  clk,
    // OPERAND STAGE
    input  logic                  operand_en_s2,
    input  cm_jac_cpx_t           a_s2,
    input  logic signed [B_W-1:0] b_re_s2,
    input  logic signed [B_W-1:0] b_im_s2,
    input  logic                  neg_ii_s2,           // minus a_im * b_im in the real part
    input  logic                  neg_ri_s2,           // minus a_re * b_im in the imaginary part
    input  logic                  neg_ir_s2,           // minus a_im * b_re in the imaginary part
    // MULTIPLY AND ACCUMULATE
    input  logic                  mul_en_s3,
    input  logic                  acc_en_s4,
    input  logic                  acc_first_s4,
    input  logic                  acc_phase2_s4,
    // RESOLVE, ROUND AND SATURATE
    input  logic                  low_en_s5,
    input  logic                  high_en_s6,
    input  logic                  saturate_en_s7,
    input  logic                  saturate_phase2_s7,
    output logic signed [B_W-1:0] result_re_s8,
    output logic signed [B_W-1:0] result_im_s8
);

  // With every V entry at -2 - 2j and T saturated low, a phase-2 sum of 64
  // terms reaches +2^73, so the sum needs 75 signed bits.
  localparam int unsigned ACC_W = TRK_ACC_W;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned A0_W = JAC_A_W;
  localparam int unsigned T_SHIFT = TRK_ACC_FRAC - TRK_T_FRAC;
  localparam int unsigned A0_SHIFT = TRK_ACC_FRAC - (A0_W - 1);
  localparam int unsigned PROD_W = A_W + B_W;
  localparam int unsigned A_LOW = 16;  // split points of the multiplier
  localparam int unsigned B_LOW = 18;
  localparam int unsigned HIGH_CROSS_W = (A_W - A_LOW) + B_LOW;
  localparam int unsigned LOW_CROSS_W = A_LOW + (B_W - B_LOW);

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  // Conjugation on either side is carried by the sign of one A operand per
  // product, so the B operands are never negated and stay 36 bits.
  logic signed [A_W-1:0] a_rr_s3;
  logic signed [A_W-1:0] a_ii_s3;
  logic signed [A_W-1:0] a_ri_s3;
  logic signed [A_W-1:0] a_ir_s3;
  logic signed [B_W-1:0] b_re_s3;
  logic signed [B_W-1:0] b_im_s3;

  always_ff @(posedge clk) begin
    if (operand_en_s2) begin
      logic signed [A_W-1:0] a_re;
      logic signed [A_W-1:0] a_im;
      a_re = A_W'(a_s2.re);
      a_im = A_W'(a_s2.im);
      a_rr_s3 <= a_re;
      a_ii_s3 <= neg_ii_s2 ? -a_im : a_im;
      a_ri_s3 <= neg_ri_s2 ? -a_re : a_re;
      a_ir_s3 <= neg_ir_s2 ? -a_im : a_im;
      b_re_s3 <= b_re_s2;
      b_im_s3 <= b_im_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  localparam int unsigned PRODUCTS = 4;  // rr, ii (real part), ri, ir (imaginary part)

  logic signed [A_W-1:0] mul_a_s3[PRODUCTS];
  logic signed [B_W-1:0] mul_b_s3[PRODUCTS];

  assign mul_a_s3[0] = a_rr_s3;
  assign mul_b_s3[0] = b_re_s3;
  assign mul_a_s3[1] = a_ii_s3;
  assign mul_b_s3[1] = b_im_s3;
  assign mul_a_s3[2] = a_ri_s3;
  assign mul_b_s3[2] = b_im_s3;
  assign mul_a_s3[3] = a_ir_s3;
  assign mul_b_s3[3] = b_re_s3;

  logic [PRODUCTS-1:0][ACC_W-1:0] outer_term_s4;
  logic [PRODUCTS-1:0][ACC_W-1:0] high_term_s4;
  logic [PRODUCTS-1:0][ACC_W-1:0] low_term_s4;

  for (genvar product = 0; product < PRODUCTS; product++) begin : g_mul
    logic signed [PROD_W-1:0] outer_s4;
    logic signed [HIGH_CROSS_W-1:0] high_cross_s4;
    logic signed [LOW_CROSS_W-1:0] low_cross_s4;

    cm_track_mul u_mul (
        .clk          (clk),
        .en_s3        (mul_en_s3),
        .a_s3         (mul_a_s3[product]),
        .b_s3         (mul_b_s3[product]),
        .outer_s4     (outer_s4),
        .high_cross_s4(high_cross_s4),
        .low_cross_s4 (low_cross_s4)
    );

    assign outer_term_s4[product] = ACC_W'(outer_s4);
    assign high_term_s4[product]  = ACC_W'(high_cross_s4) << A_LOW;
    assign low_term_s4[product]   = ACC_W'(low_cross_s4) << B_LOW;
  end

  // ---------------------------------------------------------------------------
  // CARRY-SAVE ACCUMULATION
  // ---------------------------------------------------------------------------
  // The sum is kept as a sum and carry word pair, so no carry runs through the
  // whole word inside the loop. The first term of a run starts from the rounding
  // constant, which saves an adder at the end.
  function automatic logic [1:0][ACC_W-1:0] compress(
      input logic [ACC_W-1:0] x, input logic [ACC_W-1:0] y, input logic [ACC_W-1:0] z);
    compress[0] = x ^ y ^ z;
    compress[1] = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  logic [1:0][ACC_W-1:0] acc_re_s5;  // sum, carry
  logic [1:0][ACC_W-1:0] acc_im_s5;
  logic [1:0][ACC_W-1:0] next_re;
  logic [1:0][ACC_W-1:0] next_im;
  logic [ACC_W-1:0] round_bias;

  assign round_bias = acc_phase2_s4 ? ACC_W'(1) << (A0_SHIFT - 1) : ACC_W'(1) << (T_SHIFT - 1);

  function automatic logic [1:0][ACC_W-1:0] accumulate(
      input logic [1:0][ACC_W-1:0] acc, input logic [ACC_W-1:0] term_0,
      input logic [ACC_W-1:0] term_1, input logic [ACC_W-1:0] term_2,
      input logic [ACC_W-1:0] term_3, input logic [ACC_W-1:0] term_4,
      input logic [ACC_W-1:0] term_5);
    logic [1:0][ACC_W-1:0] first;
    logic [1:0][ACC_W-1:0] second;
    logic [1:0][ACC_W-1:0] third;
    logic [1:0][ACC_W-1:0] fourth;
    logic [1:0][ACC_W-1:0] fifth;
    first  = compress(term_0, term_1, term_2);
    second = compress(term_3, term_4, term_5);
    third  = compress(first[0], first[1], second[0]);
    fourth = compress(second[1], acc[0], acc[1]);
    fifth  = compress(third[0], third[1], fourth[0]);
    return compress(fifth[0], fifth[1], fourth[1]);
  endfunction

  always_comb begin
    logic [1:0][ACC_W-1:0] base_re;
    logic [1:0][ACC_W-1:0] base_im;
    base_re = acc_first_s4 ? {{ACC_W{1'b0}}, round_bias} : acc_re_s5;
    base_im = acc_first_s4 ? {{ACC_W{1'b0}}, round_bias} : acc_im_s5;
    next_re = accumulate(
      base_re,
      outer_term_s4[0],
      high_term_s4[0],
      low_term_s4[0],
      outer_term_s4[1],
      high_term_s4[1],
      low_term_s4[1]
    );
    next_im = accumulate(
      base_im,
      outer_term_s4[2],
      high_term_s4[2],
      low_term_s4[2],
      outer_term_s4[3],
      high_term_s4[3],
      low_term_s4[3]
    );
  end

  always_ff @(posedge clk) begin
    if (acc_en_s4) begin
      acc_re_s5 <= next_re;
      acc_im_s5 <= next_im;
    end
  end

  // ---------------------------------------------------------------------------
  // RESOLVE
  // ---------------------------------------------------------------------------
  // Sum and carry are added in two halves over two cycles.
  typedef struct packed {
    logic [LOW_W:0]    low;  // with carry out
    logic [HIGH_W-1:0] high_sum;
    logic [HIGH_W-1:0] high_carry;
  } split_sum_t;

  function automatic split_sum_t add_low(input logic [1:0][ACC_W-1:0] acc);
    add_low.low        = (LOW_W + 1)'(acc[0][LOW_W-1:0]) + (LOW_W + 1)'(acc[1][LOW_W-1:0]);
    add_low.high_sum   = acc[0][ACC_W-1:LOW_W];
    add_low.high_carry = acc[1][ACC_W-1:LOW_W];
  endfunction

  function automatic logic [ACC_W-1:0] add_high(input split_sum_t part);
    logic [HIGH_W-1:0] high;
    high = part.high_sum + part.high_carry + HIGH_W'(part.low[LOW_W]);
    return {high, part.low[LOW_W-1:0]};
  endfunction

  split_sum_t split_re_s6;
  split_sum_t split_im_s6;
  logic signed [ACC_W-1:0] total_re_s7;
  logic signed [ACC_W-1:0] total_im_s7;

  always_ff @(posedge clk) begin
    if (low_en_s5) begin
      split_re_s6 <= add_low(acc_re_s5);
      split_im_s6 <= add_low(acc_im_s5);
    end
    if (high_en_s6) begin
      total_re_s7 <= add_high(split_re_s6);
      total_im_s7 <= add_high(split_im_s6);
    end
  end

  // ---------------------------------------------------------------------------
  // SHIFT AND SATURATE
  // ---------------------------------------------------------------------------
  localparam logic signed [ACC_W-1:0] T_MAX = {{(ACC_W - B_W + 1) {1'b0}}, {(B_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] A0_MAX = {{(ACC_W - A0_W + 1) {1'b0}}, {(A0_W - 1) {1'b1}}};

  // The bias is already in the sum, so the shift alone rounds half up.
  function automatic logic signed [B_W-1:0] saturate(input logic signed [ACC_W-1:0] total,
                                                     input logic phase2);
    logic signed [ACC_W-1:0] shifted;
    logic signed [ACC_W-1:0] limit_max;
    logic signed [ACC_W-1:0] limit_min;
    if (phase2) begin
      shifted   = total >>> A0_SHIFT;
      limit_max = A0_MAX;
    end else begin
      shifted   = total >>> T_SHIFT;
      limit_max = T_MAX;
    end
    limit_min = ~limit_max;
    if (shifted > limit_max) return B_W'(limit_max);
    if (shifted < limit_min) return B_W'(limit_min);
    return B_W'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (saturate_en_s7) begin
      result_re_s8 <= saturate(total_re_s7, saturate_phase2_s7);
      result_im_s8 <= saturate(total_im_s7, saturate_phase2_s7);
    end
  end

endmodule
