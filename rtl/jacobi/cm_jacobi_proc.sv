// One physical processor of the Jacobi array, holding an 8x8 block of the upper triangle.
module cm_jacobi_proc
  import cm_pkg::*;
#(
    parameter int unsigned ROW_BLOCK = 0,
    parameter int unsigned COL_BLOCK = 0
) (
    input logic clk,
    input logic rst_n,
    input logic arr_proc_flush,
    input logic arr_proc_load_valid,
    input cm_jac_load_t arr_proc_load,
    input logic arr_proc_rot_bcast,
    input cm_jac_rot_t [3:0] arr_proc_rot_row,  // pairs of the block row
    input cm_jac_rot_t [3:0] arr_proc_rot_col,  // pairs of the block column
    input logic arr_proc_upd_valid,
    input logic [3:0] arr_proc_upd_block,  // {row pair, column pair}
    input logic arr_proc_exchange,
    input cm_jac_cpx_t [JAC_BLOCK*JAC_BLOCK-1:0] arr_proc_xchg,  // entry after the exchange
    output cm_jac_cpx_t [JAC_BLOCK*JAC_BLOCK-1:0] proc_arr_entry
);

  localparam bit IS_DIAG = (ROW_BLOCK == COL_BLOCK);
  localparam int unsigned B = JAC_BLOCK;

  function automatic cm_jac_cpx_t cpx_conj(input cm_jac_cpx_t x);
    cm_jac_cpx_t y;
    y.re = x.re;
    y.im = (x.im == {1'b1, {(JAC_A_W - 1) {1'b0}}}) ? {1'b0, {(JAC_A_W - 1) {1'b1}}} : -x.im;
    return y;
  endfunction

  cm_jac_cpx_t [B-1:0][B-1:0] entry;  // [row][col], zero below the diagonal of a diagonal block
  cm_jac_rot_t [  3:0]        rot_row_q;
  cm_jac_rot_t [  3:0]        rot_col_q;
  logic                       load_hit;
  logic        [  1:0]        upd_row_pair;
  logic        [  1:0]        upd_col_pair;
  cm_jac_cpx_t [  1:0][  1:0] upd_x;
  logic                       wb_valid;
  logic        [  3:0]        wb_block;
  cm_jac_cpx_t [  1:0][  1:0] wb_y;

  // ROTATION BROADCAST
  always_ff @(posedge clk) begin
    if (arr_proc_rot_bcast) begin
      rot_row_q <= arr_proc_rot_row;
      rot_col_q <= arr_proc_rot_col;
    end
  end

  // OPERAND SELECT
  assign upd_row_pair = arr_proc_upd_block[3:2];
  assign upd_col_pair = arr_proc_upd_block[1:0];

  always_comb begin
    upd_x[0][0] = entry[2*upd_row_pair][2*upd_col_pair];
    upd_x[0][1] = entry[2*upd_row_pair][2*upd_col_pair+1];
    upd_x[1][0] = entry[2*upd_row_pair+1][2*upd_col_pair];
    upd_x[1][1] = entry[2*upd_row_pair+1][2*upd_col_pair+1];
    // The lower entry of a diagonal pair is not held, so rebuild it from b.
    if (IS_DIAG && upd_row_pair == upd_col_pair) upd_x[1][0] = cpx_conj(upd_x[0][1]);
  end

  // TWO-SIDED UPDATE
  cm_jacobi_rot_block #(
      .INDEX_W(4)
  ) u_rot_block (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (arr_proc_flush),
      .in_valid  (arr_proc_upd_valid),
      .in_tag    (arr_proc_upd_block),
      .in_x      (upd_x),
      .in_rot_col(rot_col_q[upd_col_pair]),
      .rot_row   (rot_row_q),
      .out_valid (wb_valid),
      .out_tag   (wb_block),
      .out_y     (wb_y)
  );

  // ENTRY STORAGE
  assign load_hit = arr_proc_load_valid && (arr_proc_load.row[5:3] == 3'(ROW_BLOCK))
                    && (arr_proc_load.col_group == 3'(COL_BLOCK));

  for (genvar r = 0; r < B; r++) begin : g_row
    for (genvar c = 0; c < B; c++) begin : g_col
      localparam logic [3:0] BLOCK = {2'(r / 2), 2'(c / 2)};
      localparam bit DIAG_ENTRY = IS_DIAG && (r == c);
      localparam bit PAIR_B = IS_DIAG && (r / 2 == c / 2) && (r < c);

      if (IS_DIAG && r > c) begin : g_none
        assign entry[r][c] = '0;
      end else begin : g_held
        logic load_we;
        logic upd_we;
        logic signed [JAC_A_W-1:0] re_q;

        assign load_we = load_hit && (arr_proc_load.row[2:0] == 3'(r));
        assign upd_we  = wb_valid && (wb_block == BLOCK);

        always_ff @(posedge clk) begin
          if (arr_proc_exchange) re_q <= arr_proc_xchg[B*r+c].re;
          else if (load_we) re_q <= arr_proc_load.entry[c].re;
          else if (upd_we) re_q <= PAIR_B ? '0 : wb_y[r%2][c%2].re;
        end

        if (DIAG_ENTRY) begin : g_real
          assign entry[r][c].re = re_q;
          assign entry[r][c].im = '0;
        end else begin : g_cpx
          logic signed [JAC_A_W-1:0] im_q;

          always_ff @(posedge clk) begin
            if (arr_proc_exchange) im_q <= arr_proc_xchg[B*r+c].im;
            else if (load_we) im_q <= arr_proc_load.entry[c].im;
            else if (upd_we) im_q <= PAIR_B ? '0 : wb_y[r%2][c%2].im;
          end

          assign entry[r][c].re = re_q;
          assign entry[r][c].im = im_q;
        end
      end

      assign proc_arr_entry[B*r+c] = entry[r][c];
    end
  end

  // Entries below the diagonal, and imaginary parts on it, are never stored here.
  if (IS_DIAG) begin : g_diag_unused
    logic unused_lower;
    always_comb begin
      unused_lower = 1'b0;
      for (int r = 0; r < B; r++) begin
        for (int c = 0; c <= r; c++) begin
          unused_lower ^= ^arr_proc_xchg[B*r+c].im;
          if (c < r) unused_lower ^= ^arr_proc_xchg[B*r+c].re;
        end
      end
      unused_lower ^= ^arr_proc_load.entry[0].im;
    end
  end

endmodule
