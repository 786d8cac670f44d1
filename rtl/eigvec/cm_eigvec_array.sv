// Eigenvector array: V over P x P processors, rotated and exchanged with the Jacobi steps.
module cm_eigvec_array
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ctl_all_soft_reset,
    output logic                      eig_ctl_quiet,
    // from the Jacobi array
    input  logic                      jac_eig_start,
    input  logic                      jac_eig_warm,
    input  logic                      jac_eig_rot_valid,
    input  cm_jac_rot_t [N_ANT/2-1:0] jac_eig_rot,
    output logic                      eig_jac_step_done,
    // column read
    input  logic        [        5:0] sel_eig_rd_col,
    output cm_jac_cpx_t [  N_ANT-1:0] eig_sel_col,
    // row load and row read
    input  logic                      trk_eig_load_valid,
    input  logic        [        5:0] trk_eig_load_row,
    input  cm_jac_cpx_t [  N_ANT-1:0] trk_eig_load_data,
    input  logic        [        5:0] trk_eig_rd_row,
    output cm_jac_cpx_t [  N_ANT-1:0] eig_trk_row
);

  localparam int unsigned B = JAC_BLOCK;
  localparam int unsigned P = N_ANT / B;
  localparam int unsigned P_W = (P > 1) ? $clog2(P) : 1;

  // STEP SCHEDULE (cycles after the rotation strobe, less one)
  localparam int unsigned UPD_SLOTS = 32;
  localparam int unsigned UPD_LATENCY = 4;
  localparam int unsigned XCHG_COUNT = UPD_SLOTS + UPD_LATENCY;
  localparam int unsigned COUNT_W = $clog2(XCHG_COUNT + 1);

  // Source position of position q in the exchange.
  function automatic int unsigned src_pos(input int unsigned q);
    if (q == 0) return 0;
    if (q == 2) return 1;
    if (q == N_ANT - 1) return N_ANT - 2;
    if (q % 2 == 0) return q - 2;
    return q + 2;
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic               active_q;
  logic [COUNT_W-1:0] count_q;
  logic               step_done_q;
  logic               quiet_q;
  logic               upd_valid;
  logic               exchange;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      count_q     <= '0;
      step_done_q <= 1'b0;
      quiet_q     <= 1'b0;
    end else begin
      quiet_q     <= ctl_all_soft_reset && !active_q;
      step_done_q <= exchange && !ctl_all_soft_reset;
      if (ctl_all_soft_reset || jac_eig_start) begin
        active_q <= 1'b0;
      end else if (jac_eig_rot_valid) begin
        active_q <= 1'b1;
        count_q  <= '0;
      end else if (active_q) begin
        if (exchange) active_q <= 1'b0;
        count_q <= count_q + COUNT_W'(1);
      end
    end
  end

  assign upd_valid         = active_q && (count_q < COUNT_W'(UPD_SLOTS));
  assign exchange          = active_q && (count_q == COUNT_W'(XCHG_COUNT));
  assign eig_jac_step_done = step_done_q;
  assign eig_ctl_quiet     = quiet_q;

  // ---------------------------------------------------------------------------
  // ROW LOAD REGISTER
  // ---------------------------------------------------------------------------
  // A row fans out to every block row, so it is registered here rather than
  // taken straight from the transform's RAM.
  logic                    load_valid_q;
  logic        [      5:0] load_row_q;
  cm_jac_cpx_t [N_ANT-1:0] load_data_q;
  logic                    identity_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_valid_q <= 1'b0;
    else load_valid_q <= trk_eig_load_valid && !ctl_all_soft_reset;
  end

  always_ff @(posedge clk) begin
    if (trk_eig_load_valid) begin
      load_row_q  <= trk_eig_load_row;
      load_data_q <= trk_eig_load_data;
    end
  end

  assign identity_load = jac_eig_start && !jac_eig_warm;

  // ---------------------------------------------------------------------------
  // PROCESSORS
  // ---------------------------------------------------------------------------
  cm_jac_cpx_t [  P-1:0][P-1:0][B*B-1:0] proc_entry;
  cm_jac_cpx_t [  P-1:0][P-1:0][B*B-1:0] proc_xchg;
  cm_jac_cpx_t [  P-1:0][P-1:0][  B-1:0] proc_rd_s1;
  cm_jac_cpx_t [  P-1:0][P-1:0][  B-1:0] proc_rd_row_s1;
  logic        [P_W-1:0]                 rd_block_s1;
  logic        [P_W-1:0]                 rd_row_block_s1;
  logic        [  P-1:0]                 load_block;

  for (genvar i = 0; i < P; i++) begin : g_prow
    assign load_block[i] = load_valid_q && (load_row_q[5:3] == 3'(i));

    for (genvar j = 0; j < P; j++) begin : g_pcol
      cm_eigvec_proc #(
          .ROW_BLOCK(i),
          .COL_BLOCK(j)
      ) u_proc (
          .clk                (clk),
          .rst_n              (rst_n),
          .arr_proc_flush     (ctl_all_soft_reset),
          .arr_proc_start     (identity_load),
          .arr_proc_rot_latch (jac_eig_rot_valid),
          .arr_proc_rot       (jac_eig_rot[4*j+:4]),
          .arr_proc_upd_valid (upd_valid),
          .arr_proc_upd_slot  (count_q[4:0]),
          .arr_proc_exchange  (exchange),
          .arr_proc_xchg      (proc_xchg[i][j]),
          .arr_proc_load_valid(load_block[i]),
          .arr_proc_load_row  (load_row_q[2:0]),
          .arr_proc_load_data (load_data_q[B*j+:B]),
          .arr_proc_rd_col    (sel_eig_rd_col[2:0]),
          .arr_proc_rd_row    (trk_eig_rd_row[2:0]),
          .arr_proc_rd_block  (trk_eig_rd_row[5:3] & 3'(P - 1)),
          .proc_arr_entry     (proc_entry[i][j]),
          .proc_arr_rd_s1     (proc_rd_s1[i][j]),
          .proc_arr_rd_row_s1 (proc_rd_row_s1[i][j])
      );

      // COLUMN EXCHANGE
      for (genvar r = 0; r < B; r++) begin : g_xr
        for (genvar c = 0; c < B; c++) begin : g_xc
          localparam int unsigned SRC_Q = src_pos(B * j + c);
          assign proc_xchg[i][j][B*r+c] = proc_entry[i][SRC_Q/B][B*r+(SRC_Q%B)];
        end
      end
    end
  end

  // COLUMN READ, SECOND STAGE
  always_ff @(posedge clk) begin
    for (int i = 0; i < P; i++) begin
      for (int r = 0; r < B; r++) eig_sel_col[B*i+r] <= proc_rd_s1[i][rd_block_s1][r];
    end
  end

  // ROW READ, SECOND STAGE
  always_ff @(posedge clk) begin
    for (int j = 0; j < P; j++) begin
      for (int c = 0; c < B; c++) eig_trk_row[B*j+c] <= proc_rd_row_s1[rd_row_block_s1][j][c];
    end
  end

  if (P > 1) begin : g_rd_block
    always_ff @(posedge clk) begin
      rd_block_s1     <= sel_eig_rd_col[3+:P_W];
      rd_row_block_s1 <= trk_eig_rd_row[3+:P_W];
    end
  end else begin : g_rd_single
    assign rd_block_s1     = '0;
    assign rd_row_block_s1 = '0;
  end

  // Column and row bits above the matrix size are ignored.
  if (P < 8) begin : g_rd_unused
    logic unused_rd_col;
    assign unused_rd_col = ^{sel_eig_rd_col[5:3+P_W], trk_eig_rd_row[5:3+P_W]};
  end

endmodule
