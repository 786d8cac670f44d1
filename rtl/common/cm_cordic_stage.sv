// One or two CORDIC micro-rotations followed by a pipeline register.
module cm_cordic_stage #(
    parameter int unsigned DATA_W     = 26,
    parameter int unsigned ANGLE_W    = 24,
    parameter int unsigned ANGLE_FRAC = 22,   // angle unit 2^-ANGLE_FRAC rad, at most 30
    parameter int unsigned FIRST_ITER = 0,
    parameter int unsigned ITERS      = 2,
    parameter bit          VECTORING  = 1'b1  // drive y to zero, else drive z to zero
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [ DATA_W-1:0] in_x,
    input  logic signed [ DATA_W-1:0] in_y,
    input  logic signed [ANGLE_W-1:0] in_z,
    output logic                      out_valid,
    output logic signed [ DATA_W-1:0] out_x,
    output logic signed [ DATA_W-1:0] out_y,
    output logic signed [ANGLE_W-1:0] out_z
);

  // ---------------------------------------------------------------------------
  // ANGLE TABLE
  // ---------------------------------------------------------------------------
  // atan(2^-i) in units of 2^-30 rad, rounded to nearest
  localparam logic [31:0] ATAN_TABLE[32] = '{
      32'd843314857,
      32'd497837829,
      32'd263043837,
      32'd133525159,
      32'd67021687,
      32'd33543516,
      32'd16775851,
      32'd8388437,
      32'd4194283,
      32'd2097149,
      32'd1048576,
      32'd524288,
      32'd262144,
      32'd131072,
      32'd65536,
      32'd32768,
      32'd16384,
      32'd8192,
      32'd4096,
      32'd2048,
      32'd1024,
      32'd512,
      32'd256,
      32'd128,
      32'd64,
      32'd32,
      32'd16,
      32'd8,
      32'd4,
      32'd2,
      32'd1,
      32'd1
  };

  localparam logic [31:0] TABLE_HALF = (ANGLE_FRAC >= 30) ? 32'd0 : 32'd1 << (29 - ANGLE_FRAC);

  function automatic logic signed [ANGLE_W-1:0] table_angle(input logic [4:0] iter);
    return ANGLE_W'((ATAN_TABLE[iter] + TABLE_HALF) >> (30 - ANGLE_FRAC));
  endfunction

  if (ITERS < 1 || ITERS > 2 || FIRST_ITER + ITERS > 32 || ANGLE_FRAC > 30) begin : g_bad_parameters
    $error("cm_cordic_stage: unsupported parameters");
  end

  // ---------------------------------------------------------------------------
  // MICRO-ROTATIONS
  // ---------------------------------------------------------------------------
  logic signed [ DATA_W-1:0] x_step[ITERS+1];
  logic signed [ DATA_W-1:0] y_step[ITERS+1];
  logic signed [ANGLE_W-1:0] z_step[ITERS+1];

  always_comb begin
    x_step[0] = in_x;
    y_step[0] = in_y;
    z_step[0] = in_z;
    for (int unsigned n = 0; n < ITERS; n++) begin
      logic counterclockwise;
      logic signed [DATA_W-1:0] x_shifted;
      logic signed [DATA_W-1:0] y_shifted;
      counterclockwise = (VECTORING & y_step[n][DATA_W-1]) | (~VECTORING & ~z_step[n][ANGLE_W-1]);
      x_shifted = x_step[n] >>> (FIRST_ITER + n);
      y_shifted = y_step[n] >>> (FIRST_ITER + n);
      if (counterclockwise) begin
        x_step[n+1] = x_step[n] - y_shifted;
        y_step[n+1] = y_step[n] + x_shifted;
        z_step[n+1] = z_step[n] - table_angle(5'(FIRST_ITER + n));
      end else begin
        x_step[n+1] = x_step[n] + y_shifted;
        y_step[n+1] = y_step[n] - x_shifted;
        z_step[n+1] = z_step[n] + table_angle(5'(FIRST_ITER + n));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PIPELINE REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_x <= x_step[ITERS];
      out_y <= y_step[ITERS];
      out_z <= z_step[ITERS];
    end
  end

endmodule
