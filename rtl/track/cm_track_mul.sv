// Signed 33 x 36 product of the tracking transform as three registered terms.
module cm_track_mul
  import cm_pkg::*;
#(
    localparam int unsigned A_W = JAC_V_W + 1,
    localparam int unsigned B_W = TRK_T_W,
    localparam int unsigned A_LOW = 16,
    localparam int unsigned B_LOW = 18,
    localparam int unsigned HIGH_CROSS_W = (A_W - A_LOW) + B_LOW,
    localparam int unsigned LOW_CROSS_W = A_LOW + (B_W - B_LOW)
) (
    input  logic                           clk,
    input  logic                           en_s3,
    input  logic signed [         A_W-1:0] a_s3,
    input  logic signed [         B_W-1:0] b_s3,
    output logic signed [     A_W+B_W-1:0] outer_s4,       // high x high joined above low x low
    output logic signed [HIGH_CROSS_W-1:0] high_cross_s4,  // weight 2^A_LOW
    output logic signed [ LOW_CROSS_W-1:0] low_cross_s4    // weight 2^B_LOW
);

  localparam int unsigned A_HIGH = A_W - A_LOW;
  localparam int unsigned B_HIGH = B_W - B_LOW;
  localparam int unsigned HH_W = A_HIGH + B_HIGH;
  localparam int unsigned LL_W = A_LOW + B_LOW;

  // QUARTER PRODUCTS
  // Low halves are zero-extended, so the widest multiplier is 17 x 19 and fits
  // the period on registered operands.
  logic signed [A_HIGH-1:0] a_high;
  logic signed [A_LOW:0] a_low;
  logic signed [B_HIGH-1:0] b_high;
  logic signed [B_LOW:0] b_low;

  assign a_high = a_s3[A_W-1:A_LOW];
  assign a_low  = {1'b0, a_s3[A_LOW-1:0]};
  assign b_high = b_s3[B_W-1:B_LOW];
  assign b_low  = {1'b0, b_s3[B_LOW-1:0]};

  logic signed [        HH_W-1:0] high_high;
  logic        [        LL_W-1:0] low_low;
  logic signed [HIGH_CROSS_W-1:0] high_low;
  logic signed [ LOW_CROSS_W-1:0] low_high;

  assign high_high = HH_W'(a_high * b_high);
  assign high_low  = HIGH_CROSS_W'(a_high * b_low);
  assign low_high  = LOW_CROSS_W'(a_low * b_high);

  // The low product is unsigned and below 2^LL_W, so it is joined under the
  // high one instead of being added.
  assign low_low   = LL_W'(a_low * b_low);

  always_ff @(posedge clk) begin
    if (en_s3) begin
      outer_s4      <= {high_high, low_low};
      high_cross_s4 <= high_low;
      low_cross_s4  <= low_high;
    end
  end

endmodule
