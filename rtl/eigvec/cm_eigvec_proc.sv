// One physical processor of the eigenvector array, holding an 8x8 block of V.
module cm_eigvec_proc
  import cm_pkg::*;
#(
    parameter int unsigned ROW_BLOCK = 0,
    parameter int unsigned COL_BLOCK = 0
) (
    input logic clk,
    input logic rst_n,
    input logic arr_proc_flush,
    input logic arr_proc_start,  // load the identity
    input logic arr_proc_rot_latch,
    input cm_jac_rot_t [3:0] arr_proc_rot,  // pairs of the block column
    input logic arr_proc_upd_valid,
    input logic [4:0] arr_proc_upd_slot,  // {row, column pair}
    input logic arr_proc_exchange,
    input cm_jac_cpx_t [JAC_BLOCK*JAC_BLOCK-1:0] arr_proc_xchg,
    input logic arr_proc_load_valid,  // row load into this block row
    input logic [2:0] arr_proc_load_row,
    input cm_jac_cpx_t [JAC_BLOCK-1:0] arr_proc_load_data,
    input logic [2:0] arr_proc_rd_col,
    input logic [2:0] arr_proc_rd_row,
    input logic [2:0] arr_proc_rd_block,  // block row of the row read
    output cm_jac_cpx_t [JAC_BLOCK*JAC_BLOCK-1:0] proc_arr_entry,
    output cm_jac_cpx_t [JAC_BLOCK-1:0] proc_arr_rd_s1,  // column read, one cycle later
    output cm_jac_cpx_t [JAC_BLOCK-1:0] proc_arr_rd_row_s1  // row read, one cycle later
);

  localparam int unsigned B = JAC_BLOCK;
  localparam logic signed [JAC_V_W-1:0] V_ONE = JAC_V_W'(1) <<< (JAC_V_W - 2);  // 1.0 in Q2.30

  cm_jac_cpx_t [B-1:0][B-1:0] entry;
  cm_jac_rot_t [  3:0]        rot_q;
  logic                       wb_valid;
  logic        [  4:0]        wb_slot;
  cm_jac_cpx_t                wb_y0;
  cm_jac_cpx_t                wb_y1;

  // ROTATION LATCH
  always_ff @(posedge clk) begin
    if (arr_proc_rot_latch) rot_q <= arr_proc_rot;
  end

  // COLUMN ROTATION
  cm_jacobi_rot #(
      .ROW_SIDE(1'b0),
      .INDEX_W (5)
  ) u_rot (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (arr_proc_flush),
      .in_valid_s0 (arr_proc_upd_valid),
      .in_tag_s0   (arr_proc_upd_slot),
      .in_x0_s0    (entry[arr_proc_upd_slot[4:2]][2*arr_proc_upd_slot[1:0]]),
      .in_x1_s0    (entry[arr_proc_upd_slot[4:2]][2*arr_proc_upd_slot[1:0]+1]),
      .in_rot_s0   (rot_q[arr_proc_upd_slot[1:0]]),
      .out_valid_s4(wb_valid),
      .out_tag_s4  (wb_slot),
      .out_y0_s4   (wb_y0),
      .out_y1_s4   (wb_y1)
  );

  // ENTRY STORAGE
  for (genvar r = 0; r < B; r++) begin : g_row
    for (genvar c = 0; c < B; c++) begin : g_col
      localparam bit ON_DIAG = (ROW_BLOCK == COL_BLOCK) && (r == c);
      localparam cm_jac_cpx_t INIT = '{re: ON_DIAG ? V_ONE : '0, im: '0};
      cm_jac_cpx_t value_q;
      logic        upd_we;
      logic        load_we;

      assign upd_we  = wb_valid && (wb_slot == {3'(r), 2'(c / 2)});
      assign load_we = arr_proc_load_valid && (arr_proc_load_row == 3'(r));

      always_ff @(posedge clk) begin
        if (arr_proc_start) value_q <= INIT;
        else if (arr_proc_exchange) value_q <= arr_proc_xchg[B*r+c];
        else if (upd_we) value_q <= (c % 2 == 0) ? wb_y0 : wb_y1;
        else if (load_we) value_q <= arr_proc_load_data[c];
      end

      assign entry[r][c] = value_q;
      assign proc_arr_entry[B*r+c] = value_q;
    end
  end

  // COLUMN AND ROW READ
  always_ff @(posedge clk) begin
    for (int r = 0; r < B; r++) proc_arr_rd_s1[r] <= entry[r][arr_proc_rd_col];
  end

  // The array takes the row read from one block row only, so the other block
  // rows hold their row registers.
  always_ff @(posedge clk) begin
    if (arr_proc_rd_block == 3'(ROW_BLOCK)) begin
      for (int c = 0; c < B; c++) proc_arr_rd_row_s1[c] <= entry[arr_proc_rd_row][c];
    end
  end

endmodule
