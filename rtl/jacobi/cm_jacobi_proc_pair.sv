// Pair feed and rotation capture around the diagonal processor of one block.
module cm_jacobi_proc_pair
  import cm_pkg::*;
#(
    parameter int unsigned DIAG_LATENCY = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               arr_proc_pair_valid,
    input  logic         [1:0] arr_proc_pair_index,
    input  cm_jac_pair_t [3:0] arr_proc_pair,         // current a, b, d of the pairs
    input  logic               arr_proc_rot_capture,
    input  logic         [1:0] arr_proc_rot_index,
    output cm_jac_rot_t  [3:0] proc_arr_rot,
    output logic               proc_arr_rot_valid     // for the checker
);

  logic         pair_valid_s0;
  cm_jac_pair_t pair_s0;
  logic         rot_valid;
  cm_jac_rot_t  rot;

  // PAIR REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_valid_s0 <= 1'b0;
    else pair_valid_s0 <= arr_proc_pair_valid;
  end

  always_ff @(posedge clk) begin
    if (arr_proc_pair_valid) pair_s0 <= arr_proc_pair[arr_proc_pair_index];
  end

  // DIAGONAL PROCESSOR
  cm_jacobi_diag #(
      .DIAG_LATENCY(DIAG_LATENCY)
  ) u_diag (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .jac_diag_pair_valid_s0(pair_valid_s0),
      .jac_diag_pair_s0      (pair_s0),
      .diag_jac_rot_valid    (rot_valid),
      .diag_jac_rot          (rot)
  );

  // ROTATION CAPTURE
  for (genvar m = 0; m < 4; m++) begin : g_rot
    always_ff @(posedge clk) begin
      if (arr_proc_rot_capture && rot_valid && (arr_proc_rot_index == 2'(m))) begin
        proc_arr_rot[m] <= rot;
      end
    end
  end

  assign proc_arr_rot_valid = rot_valid;

endmodule
