// Reduction tree, half sum, rounding and saturation of one beam row.
module cm_mac_row
  import cm_pkg::*;
#(
    parameter  int unsigned N_COL  = 32,
    localparam int unsigned PROD_W = 2 * IQ_W
) (
    input  logic                              clk,
    input  logic [N_COL-1:0][3:0][PROD_W-1:0] prod_s2,
    input  logic                              tree_en_s2,    // combine products valid
    input  logic                              tree_en_s3,
    input  logic                              tree_en_s4,
    input  logic                              hold_en_s5,    // first half leaves the tree
    input  logic                              sum_en_s5,     // second half leaves the tree
    input  logic [      2:0]                  out_shift_s5,
    input  logic                              out_en_s6,
    input  logic [      2:0]                  out_shift_s6,
    input  logic                              beam_on_s6,    // beam index below n_beam
    output logic [CPX_W-1:0]                  beam_s7
);

  localparam int unsigned TREE_IN = 32;  // columns padded with zeros in smaller builds
  localparam int unsigned C1_W = PROD_W + 2;
  localparam int unsigned C2_W = C1_W + 2;
  localparam int unsigned C3_W = C2_W + 2;
  localparam int unsigned ROUND_BASE = 12;

  // CELL SUMS, FIRST LEVEL
  // Each term is conj(w) * y: re = m0 + m1, im = m2 - m3.
  logic signed [TREE_IN-1:0][PROD_W:0] term_re;
  logic signed [TREE_IN-1:0][PROD_W:0] term_im;

  always_comb begin
    for (int col = 0; col < TREE_IN; col++) begin
      term_re[col] = '0;
      term_im[col] = '0;
      if (col < N_COL) begin
        term_re[col] = (PROD_W + 1)'($signed(prod_s2[col][0])) +
            (PROD_W + 1)'($signed(prod_s2[col][1]));
        term_im[col] = (PROD_W + 1)'($signed(prod_s2[col][2])) -
            (PROD_W + 1)'($signed(prod_s2[col][3]));
      end
    end
  end

  logic signed [15:0][C1_W-1:0] c1_re_s3;
  logic signed [15:0][C1_W-1:0] c1_im_s3;

  always_ff @(posedge clk) begin
    if (tree_en_s2) begin
      for (int i = 0; i < 16; i++) begin
        c1_re_s3[i] <= C1_W'($signed(term_re[2*i])) + C1_W'($signed(term_re[2*i+1]));
        c1_im_s3[i] <= C1_W'($signed(term_im[2*i])) + C1_W'($signed(term_im[2*i+1]));
      end
    end
  end

  // SECOND LEVEL, FOUR TO ONE
  logic signed [3:0][C2_W-1:0] c2_re_s4;
  logic signed [3:0][C2_W-1:0] c2_im_s4;

  always_ff @(posedge clk) begin
    if (tree_en_s3) begin
      for (int i = 0; i < 4; i++) begin
        c2_re_s4[i] <= C2_W'($signed(
            c1_re_s3[4*i]
        )) + C2_W'($signed(
            c1_re_s3[4*i+1]
        )) + C2_W'($signed(
            c1_re_s3[4*i+2]
        )) + C2_W'($signed(
            c1_re_s3[4*i+3]
        ));
        c2_im_s4[i] <= C2_W'($signed(
            c1_im_s3[4*i]
        )) + C2_W'($signed(
            c1_im_s3[4*i+1]
        )) + C2_W'($signed(
            c1_im_s3[4*i+2]
        )) + C2_W'($signed(
            c1_im_s3[4*i+3]
        ));
      end
    end
  end

  // THIRD LEVEL, FOUR TO ONE
  logic signed [C3_W-1:0] c3_re_s5;
  logic signed [C3_W-1:0] c3_im_s5;

  always_ff @(posedge clk) begin
    if (tree_en_s4) begin
      c3_re_s5 <= C3_W'($signed(
          c2_re_s4[0]
      )) + C3_W'($signed(
          c2_re_s4[1]
      )) + C3_W'($signed(
          c2_re_s4[2]
      )) + C3_W'($signed(
          c2_re_s4[3]
      ));
      c3_im_s5 <= C3_W'($signed(
          c2_im_s4[0]
      )) + C3_W'($signed(
          c2_im_s4[1]
      )) + C3_W'($signed(
          c2_im_s4[2]
      )) + C3_W'($signed(
          c2_im_s4[3]
      ));
    end
  end

  // HALF SUM AND ROUNDING
  logic signed [C3_W-1:0] half_re_s6;
  logic signed [C3_W-1:0] half_im_s6;
  logic signed [COMBINE_ACC_W-1:0] round_s5;
  logic signed [COMBINE_ACC_W-1:0] acc_re_s6;
  logic signed [COMBINE_ACC_W-1:0] acc_im_s6;

  always_ff @(posedge clk) begin
    if (hold_en_s5) begin
      half_re_s6 <= c3_re_s5;
      half_im_s6 <= c3_im_s5;
    end
  end

  assign round_s5 = COMBINE_ACC_W'(1) <<< (ROUND_BASE - 1 + int'(out_shift_s5));

  always_ff @(posedge clk) begin
    if (sum_en_s5) begin
      acc_re_s6 <= COMBINE_ACC_W'(half_re_s6) + COMBINE_ACC_W'(c3_re_s5) + round_s5;
      acc_im_s6 <= COMBINE_ACC_W'(half_im_s6) + COMBINE_ACC_W'(c3_im_s5) + round_s5;
    end
  end

  // SHIFT AND SATURATE
  localparam logic signed [COMBINE_ACC_W-1:0] SAT_MAX = COMBINE_ACC_W'(32767);
  localparam logic signed [COMBINE_ACC_W-1:0] SAT_MIN = -COMBINE_ACC_W'(32768);

  function automatic logic [IQ_W-1:0] saturate(logic signed [COMBINE_ACC_W-1:0] value);
    if (value > SAT_MAX) return 16'h7fff;
    if (value < SAT_MIN) return 16'h8000;
    return value[IQ_W-1:0];
  endfunction

  logic signed [COMBINE_ACC_W-1:0] shifted_re;
  logic signed [COMBINE_ACC_W-1:0] shifted_im;

  assign shifted_re = acc_re_s6 >>> (ROUND_BASE + int'(out_shift_s6));
  assign shifted_im = acc_im_s6 >>> (ROUND_BASE + int'(out_shift_s6));

  always_ff @(posedge clk) begin
    if (out_en_s6) begin
      beam_s7 <= beam_on_s6 ? {saturate(shifted_im), saturate(shifted_re)} : '0;
    end
  end

endmodule
