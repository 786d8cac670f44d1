// One complex multiply-accumulate cell of the MAC array.
module cm_mac_cell
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned ROW = 0,
    parameter int unsigned COL = 0,
    localparam int unsigned N_ROW = N_ANT / 4,
    localparam int unsigned N_COL = N_ANT / 2,
    localparam int unsigned PROD_W = 2 * IQ_W
) (
    input  logic                            clk,
    // MULTIPLY STAGE
    input  logic                            mul_valid_s1,
    input  logic                            mul_cov_s1,    // covariance, else combine
    input  logic [      1:0]                mul_step_s1,   // half or covariance step
    input  logic                            mul_dl_s1,     // precode: layer ROW of the DL vector
    input  logic [N_ANT-1:0][    CPX_W-1:0] vec_s1,
    input  logic [CPX_W-1:0]                weight_s1,
    // ACCUMULATE STAGE
    input  logic                            acc_valid_s2,
    input  logic                            acc_first_s2,  // first vector of a run
    input  logic [      1:0]                acc_step_s2,
    output logic [      3:0][   PROD_W-1:0] prod_s2,
    output logic [      3:0][MAC_ACC_W-1:0] acc_re,
    output logic [      3:0][MAC_ACC_W-1:0] acc_im
);

  // CONSTANT OPERAND MAP
  function automatic logic [10:0] slot_of(int unsigned step);
    return 11'((step * N_ROW + ROW) * N_COL + COL);
  endfunction

  localparam int unsigned A_INDEX[4] = '{
      cm_cov_map_table::slot_a(N_ANT, slot_of(0)),
      cm_cov_map_table::slot_a(N_ANT, slot_of(1)),
      cm_cov_map_table::slot_a(N_ANT, slot_of(2)),
      cm_cov_map_table::slot_a(N_ANT, slot_of(3))
  };
  localparam int unsigned B_INDEX[4] = '{
      cm_cov_map_table::slot_b(N_ANT, slot_of(0)),
      cm_cov_map_table::slot_b(N_ANT, slot_of(1)),
      cm_cov_map_table::slot_b(N_ANT, slot_of(2)),
      cm_cov_map_table::slot_b(N_ANT, slot_of(3))
  };
  localparam logic [3:0] DIAG_STEP = {
    cm_cov_map_table::slot_diag(N_ANT, slot_of(3)) != 0,
    cm_cov_map_table::slot_diag(N_ANT, slot_of(2)) != 0,
    cm_cov_map_table::slot_diag(N_ANT, slot_of(1)) != 0,
    cm_cov_map_table::slot_diag(N_ANT, slot_of(0)) != 0
  };

  // OPERAND SELECT
  logic [CPX_W-1:0] operand_a;
  logic [CPX_W-1:0] operand_b;

  always_comb begin
    operand_a = vec_s1[mul_step_s1[0]?N_COL+COL : COL];
    operand_b = weight_s1;
    if (mul_dl_s1) operand_a = vec_s1[ROW];
    if (mul_cov_s1) begin
      case (mul_step_s1)
        2'd0: begin
          operand_a = vec_s1[A_INDEX[0]];
          operand_b = vec_s1[B_INDEX[0]];
        end
        2'd1: begin
          operand_a = vec_s1[A_INDEX[1]];
          operand_b = vec_s1[B_INDEX[1]];
        end
        2'd2: begin
          operand_a = vec_s1[A_INDEX[2]];
          operand_b = vec_s1[B_INDEX[2]];
        end
        default: begin
          operand_a = vec_s1[A_INDEX[3]];
          operand_b = vec_s1[B_INDEX[3]];
        end
      endcase
    end
  end

  // MULTIPLY
  // A diagonal pair squares both operands: the real lane gets |a|^2 and the imaginary lane |b|^2.
  logic signed [IQ_W-1:0] a_re;
  logic signed [IQ_W-1:0] a_im;
  logic signed [IQ_W-1:0] b_re;
  logic signed [IQ_W-1:0] b_im;

  assign a_re = operand_a[IQ_W-1:0];
  assign a_im = operand_a[CPX_W-1:IQ_W];
  assign b_re = operand_b[IQ_W-1:0];
  assign b_im = operand_b[CPX_W-1:IQ_W];

  logic signed [3:0][IQ_W-1:0] mul_x;
  logic signed [3:0][IQ_W-1:0] mul_y;

  assign mul_x[0] = a_re;
  assign mul_x[1] = a_im;
  assign mul_y[2] = b_re;
  assign mul_y[3] = b_im;

  if (DIAG_STEP != '0) begin : g_diag_operands
    logic diag;

    assign diag     = mul_cov_s1 && DIAG_STEP[mul_step_s1];
    assign mul_y[0] = diag ? a_re : b_re;
    assign mul_y[1] = diag ? a_im : b_im;
    assign mul_x[2] = diag ? b_re : a_im;
    assign mul_x[3] = diag ? b_im : a_re;
  end else begin : g_operands
    assign mul_y[0] = b_re;
    assign mul_y[1] = b_im;
    assign mul_x[2] = a_im;
    assign mul_x[3] = a_re;
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_mul
    logic signed [PROD_W-1:0] x_ext;
    logic signed [PROD_W-1:0] y_ext;

    assign x_ext = PROD_W'($signed(mul_x[lane]));
    assign y_ext = PROD_W'($signed(mul_y[lane]));

    always_ff @(posedge clk) begin
      if (mul_valid_s1) prod_s2[lane] <= x_ext * y_ext;
    end
  end

  // ACCUMULATE
  logic signed [3:0][MAC_ACC_W-1:0] term;
  logic signed [MAC_ACC_W-1:0] base_re;
  logic signed [MAC_ACC_W-1:0] base_im;
  logic signed [MAC_ACC_W-1:0] im_last;  // minus m3, or plus m3 for a diagonal pair
  logic signed [MAC_ACC_W-1:0] add_re;
  logic signed [MAC_ACC_W-1:0] add_im;

  for (genvar lane = 0; lane < 4; lane++) begin : g_term
    assign term[lane] = MAC_ACC_W'($signed(prod_s2[lane]));
  end

  if (DIAG_STEP != '0) begin : g_diag_sign
    assign im_last = DIAG_STEP[acc_step_s2] ? term[3] : -term[3];
  end else begin : g_sign
    assign im_last = -term[3];
  end

  assign base_re = acc_first_s2 ? '0 : acc_re[acc_step_s2];
  assign base_im = acc_first_s2 ? '0 : acc_im[acc_step_s2];
  assign add_re  = base_re + term[0] + term[1];
  assign add_im  = base_im + term[2] + im_last;

  for (genvar step = 0; step < 4; step++) begin : g_acc
    always_ff @(posedge clk) begin
      if (acc_valid_s2 && acc_step_s2 == 2'(step)) begin
        acc_re[step] <= add_re;
        acc_im[step] <= add_im;
      end
    end
  end

endmodule
