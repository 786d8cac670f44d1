// Precode column tree of one antenna column: layer sum, rounding, saturation and calibration.
module cm_mac_col
  import cm_pkg::*;
#(
    parameter  int unsigned N_BEAM = 16,
    localparam int unsigned PROD_W = 2 * IQ_W
) (
    input logic clk,
    input logic [N_BEAM-1:0][3:0][PROD_W-1:0] prod_s3,  // products of this column in every row
    input logic tree_en_s3,  // precode products valid
    input logic tree_en_s4,
    input logic [2:0] dl_shift_s4,
    input logic sat_en_s5,
    input logic [2:0] dl_shift_s5,
    input logic [CPX_W-1:0] cal_s1,  // Q2.14, from the weight store
    input logic cal_en_s1,
    input logic cal_en_s2,
    input logic cal_en_s3,
    input logic cal_en_s4,
    input logic cal_en_s5,
    input logic mul_en_s6,
    input logic out_en_s7,
    input logic hold_en_s8,  // first half is complete
    output logic [CPX_W-1:0] antenna_s8,
    output logic [CPX_W-1:0] antenna_hold_s9
);

  localparam int unsigned SUM_W = COMBINE_ACC_W;
  localparam int unsigned ROUND_BASE = 12;
  localparam int unsigned CAL_FRAC = 14;
  localparam int unsigned CAL_W = PROD_W + 2;  // exact calibrated sum with its rounding

  // PRODUCT REGISTERS
  // The products come from every row of the array, so they are registered before any adder.
  logic [N_BEAM-1:0][3:0][PROD_W-1:0] prod_s4;

  always_ff @(posedge clk) begin
    if (tree_en_s3) prod_s4 <= prod_s3;
  end

  // LAYER SUM WITH ROUNDING
  // Each layer term is conj(w) * s: re = m0 + m1, im = m2 - m3.
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] sum_re_s5;
  logic signed [SUM_W-1:0] sum_im_s5;

  always_comb begin
    sum_re = SUM_W'(1) <<< (ROUND_BASE - 1 + int'(dl_shift_s4));
    sum_im = sum_re;
    for (int row = 0; row < N_BEAM; row++) begin
      sum_re = sum_re + SUM_W'($signed(prod_s4[row][0])) + SUM_W'($signed(prod_s4[row][1]));
      sum_im = sum_im + SUM_W'($signed(prod_s4[row][2])) - SUM_W'($signed(prod_s4[row][3]));
    end
  end

  always_ff @(posedge clk) begin
    if (tree_en_s4) begin
      sum_re_s5 <= sum_re;
      sum_im_s5 <= sum_im;
    end
  end

  // SHIFT AND SATURATE
  localparam logic signed [SUM_W-1:0] SAT_MAX = SUM_W'(32767);
  localparam logic signed [SUM_W-1:0] SAT_MIN = -SUM_W'(32768);

  function automatic logic [IQ_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    if (value > SAT_MAX) return 16'h7fff;
    if (value < SAT_MIN) return 16'h8000;
    return value[IQ_W-1:0];
  endfunction

  logic signed [SUM_W-1:0] shifted_re;
  logic signed [SUM_W-1:0] shifted_im;
  logic signed [ IQ_W-1:0] layer_re_s6;
  logic signed [ IQ_W-1:0] layer_im_s6;

  assign shifted_re = sum_re_s5 >>> (ROUND_BASE + int'(dl_shift_s5));
  assign shifted_im = sum_im_s5 >>> (ROUND_BASE + int'(dl_shift_s5));

  always_ff @(posedge clk) begin
    if (sat_en_s5) begin
      layer_re_s6 <= saturate(shifted_re);
      layer_im_s6 <= saturate(shifted_im);
    end
  end

  // CALIBRATION PIPE
  // The factor arrives with the weights and waits here for the sum of its own half.
  logic [CPX_W-1:0] cal_s2;
  logic [CPX_W-1:0] cal_s3;
  logic [CPX_W-1:0] cal_s4;
  logic [CPX_W-1:0] cal_s5;
  logic [CPX_W-1:0] cal_s6;

  always_ff @(posedge clk) begin
    if (cal_en_s1) cal_s2 <= cal_s1;
    if (cal_en_s2) cal_s3 <= cal_s2;
    if (cal_en_s3) cal_s4 <= cal_s3;
    if (cal_en_s4) cal_s5 <= cal_s4;
    if (cal_en_s5) cal_s6 <= cal_s5;
  end

  // CALIBRATION MULTIPLY
  logic signed [ IQ_W-1:0] cal_re_s6;
  logic signed [ IQ_W-1:0] cal_im_s6;
  logic signed [CAL_W-1:0] cal_prod_re_s7;
  logic signed [CAL_W-1:0] cal_prod_im_s7;
  logic signed [CAL_W-1:0] cal_round;

  assign cal_re_s6 = cal_s6[IQ_W-1:0];
  assign cal_im_s6 = cal_s6[CPX_W-1:IQ_W];
  assign cal_round = CAL_W'(1) <<< (CAL_FRAC - 1);

  always_ff @(posedge clk) begin
    if (mul_en_s6) begin
      cal_prod_re_s7 <= CAL_W'(layer_re_s6) * CAL_W'(cal_re_s6) - CAL_W'(layer_im_s6) * CAL_W'(cal_im_s6)
          + cal_round;
      cal_prod_im_s7 <= CAL_W'(layer_re_s6) * CAL_W'(cal_im_s6) + CAL_W'(layer_im_s6) * CAL_W'(cal_re_s6)
          + cal_round;
    end
  end

  // CALIBRATED SHIFT AND SATURATE
  localparam logic signed [CAL_W-1:0] CAL_SAT_MAX = CAL_W'(32767);
  localparam logic signed [CAL_W-1:0] CAL_SAT_MIN = -CAL_W'(32768);

  function automatic logic [IQ_W-1:0] saturate_cal(logic signed [CAL_W-1:0] value);
    if (value > CAL_SAT_MAX) return 16'h7fff;
    if (value < CAL_SAT_MIN) return 16'h8000;
    return value[IQ_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (out_en_s7) begin
      antenna_s8 <= {
        saturate_cal(cal_prod_im_s7 >>> CAL_FRAC), saturate_cal(cal_prod_re_s7 >>> CAL_FRAC)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (hold_en_s8) antenna_hold_s9 <= antenna_s8;
  end

endmodule
