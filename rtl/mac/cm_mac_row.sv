// Reduction tree, half sum, rounding and saturation of one beam row.
module cm_mac_row
  import cm_pkg::*;
#(
    parameter  int unsigned N_COL  = 32,
    localparam int unsigned PROD_W = 2 * IQ_W
) (
    input  logic                              clk,
    input  logic [N_COL-1:0][3:0][PROD_W-1:0] prod_s2,
    input  logic                              prod_en_s2,    // combine or precode products valid
    input  logic                              tree_en_s3,    // combine products valid
    input  logic                              tree_en_s4,
    input  logic                              hold_en_s5,    // first half leaves the tree
    input  logic                              sum_en_s5,     // second half leaves the tree
    input  logic [      2:0]                  out_shift_s5,
    input  logic                              out_en_s6,
    input  logic [      2:0]                  out_shift_s6,
    input  logic                              beam_on_s6,    // beam index below n_beam
    output logic [N_COL-1:0][3:0][PROD_W-1:0] prod_s3,       // to the column trees
    output logic [CPX_W-1:0]                  beam_s7
);

  localparam int unsigned TREE_IN = 32;  // columns padded with zeros in smaller builds
  localparam int unsigned GROUP = 4;  // columns per first-level sum
  localparam int unsigned C4_N = TREE_IN / GROUP;
  localparam int unsigned C4_W = PROD_W + 3;
  localparam int unsigned C5_W = C4_W + 3;
  localparam int unsigned ROUND_BASE = 12;

  // PRODUCT REGISTERS
  // The products cross the array from the cells, so they are registered here before any adder.
  always_ff @(posedge clk) begin
    if (prod_en_s2) prod_s3 <= prod_s2;
  end

  logic signed [TREE_IN-1:0][3:0][PROD_W-1:0] tree_in;

  always_comb begin
    tree_in = '0;
    for (int col = 0; col < N_COL; col++) tree_in[col] = prod_s3[col];
  end

  // FIRST LEVEL, FOUR COLUMNS
  // Each column term is conj(w) * y: re = m0 + m1, im = m2 - m3.
  logic signed [C4_N-1:0][C4_W-1:0] c4_re;
  logic signed [C4_N-1:0][C4_W-1:0] c4_im;
  logic signed [C4_N-1:0][C4_W-1:0] c4_re_s4;
  logic signed [C4_N-1:0][C4_W-1:0] c4_im_s4;

  always_comb begin
    c4_re = '0;
    c4_im = '0;
    for (int i = 0; i < C4_N; i++) begin
      for (int j = 0; j < GROUP; j++) begin
        c4_re[i] = c4_re[i] + C4_W'($signed(tree_in[GROUP*i+j][0])) +
            C4_W'($signed(tree_in[GROUP*i+j][1]));
        c4_im[i] = c4_im[i] + C4_W'($signed(tree_in[GROUP*i+j][2])) -
            C4_W'($signed(tree_in[GROUP*i+j][3]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_en_s3) begin
      c4_re_s4 <= c4_re;
      c4_im_s4 <= c4_im;
    end
  end

  // SECOND LEVEL, EIGHT TO ONE
  logic signed [C5_W-1:0] c5_re;
  logic signed [C5_W-1:0] c5_im;
  logic signed [C5_W-1:0] c5_re_s5;
  logic signed [C5_W-1:0] c5_im_s5;

  always_comb begin
    c5_re = '0;
    c5_im = '0;
    for (int i = 0; i < C4_N; i++) begin
      c5_re = c5_re + C5_W'($signed(c4_re_s4[i]));
      c5_im = c5_im + C5_W'($signed(c4_im_s4[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (tree_en_s4) begin
      c5_re_s5 <= c5_re;
      c5_im_s5 <= c5_im;
    end
  end

  // HALF SUM AND ROUNDING
  // The first half takes the rounding constant as it is held, so the second half adds two operands.
  logic signed [COMBINE_ACC_W-1:0] round_s5;
  logic signed [COMBINE_ACC_W-1:0] hold_re_s6;
  logic signed [COMBINE_ACC_W-1:0] hold_im_s6;
  logic signed [COMBINE_ACC_W-1:0] acc_re_s6;
  logic signed [COMBINE_ACC_W-1:0] acc_im_s6;

  assign round_s5 = COMBINE_ACC_W'(1) <<< (ROUND_BASE - 1 + int'(out_shift_s5));

  always_ff @(posedge clk) begin
    if (hold_en_s5) begin
      hold_re_s6 <= COMBINE_ACC_W'(c5_re_s5) + round_s5;
      hold_im_s6 <= COMBINE_ACC_W'(c5_im_s5) + round_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_en_s5) begin
      acc_re_s6 <= COMBINE_ACC_W'(c5_re_s5) + hold_re_s6;
      acc_im_s6 <= COMBINE_ACC_W'(c5_im_s5) + hold_im_s6;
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
