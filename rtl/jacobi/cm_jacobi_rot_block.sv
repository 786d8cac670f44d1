// Two-sided rotation of one 2x2 block, columns first, then rows.
module cm_jacobi_rot_block
  import cm_pkg::*;
#(
    parameter int unsigned INDEX_W = 4  // block index, row pair in the upper half
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           in_valid,
    input  logic        [INDEX_W-1:0]      in_tag,
    input  cm_jac_cpx_t [        1:0][1:0] in_x,        // [row][col]
    input  cm_jac_rot_t                    in_rot_col,
    input  cm_jac_rot_t [        3:0]      rot_row,     // held for the whole update, picked by tag
    output logic                           out_valid,
    output logic        [INDEX_W-1:0]      out_tag,
    output cm_jac_cpx_t [        1:0][1:0] out_y
);

  logic        [        1:0]      col_valid_s4;
  logic        [INDEX_W-1:0]      col_tag_s4   [2];
  cm_jac_cpx_t [        1:0][1:0] t_s4;
  cm_jac_rot_t                    rot_row_s4;
  logic        [        1:0]      row_valid_s8;
  logic        [INDEX_W-1:0]      row_tag_s8   [2];

  // COLUMN ROTATION, ONE UNIT PER ROW
  for (genvar r = 0; r < 2; r++) begin : g_col
    cm_jacobi_rot #(
        .ROW_SIDE(1'b0),
        .INDEX_W (INDEX_W)
    ) u_rot (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (flush),
        .in_valid_s0 (in_valid),
        .in_tag_s0   (in_tag),
        .in_x0_s0    (in_x[r][0]),
        .in_x1_s0    (in_x[r][1]),
        .in_rot_s0   (in_rot_col),
        .out_valid_s4(col_valid_s4[r]),
        .out_tag_s4  (col_tag_s4[r]),
        .out_y0_s4   (t_s4[r][0]),
        .out_y1_s4   (t_s4[r][1])
    );
  end

  assign rot_row_s4 = rot_row[col_tag_s4[0][INDEX_W-1-:2]];

  // ROW ROTATION, ONE UNIT PER COLUMN
  for (genvar c = 0; c < 2; c++) begin : g_row
    cm_jacobi_rot #(
        .ROW_SIDE(1'b1),
        .INDEX_W (INDEX_W)
    ) u_rot (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (flush),
        .in_valid_s0 (col_valid_s4[0]),
        .in_tag_s0   (col_tag_s4[0]),
        .in_x0_s0    (t_s4[0][c]),
        .in_x1_s0    (t_s4[1][c]),
        .in_rot_s0   (rot_row_s4),
        .out_valid_s4(row_valid_s8[c]),
        .out_tag_s4  (row_tag_s8[c]),
        .out_y0_s4   (out_y[0][c]),
        .out_y1_s4   (out_y[1][c])
    );
  end

  assign out_valid = row_valid_s8[0];
  assign out_tag   = row_tag_s8[0];

  // The twin units carry identical valid and tag copies.
  logic unused_twin;
  assign unused_twin = ^{col_valid_s4[1], col_tag_s4[1], row_valid_s8[1], row_tag_s8[1]};

endmodule
