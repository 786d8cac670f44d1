// Folded Brent-Luk Jacobi array over the upper triangle, with step sequencer and exchange network.
module cm_jacobi_array
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      ctl_all_enable,
    input  logic                                      ctl_all_soft_reset,
    output logic                                      jac_ctl_quiet,
    // load and start
    input  logic                                      nrm_jac_load_valid,
    input  cm_jac_load_t                              nrm_jac_load,
    input  logic                                      nrm_jac_start,
    input  logic         [          3:0]              nrm_jac_sweeps,
    input  logic                                      trk_jac_warm,
    output logic                                      jac_busy,
    // results
    output logic                                      jac_sel_done,
    output logic         [    N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag,
    // eigenvector array
    output logic                                      jac_eig_start,
    output logic                                      jac_eig_warm,
    output logic                                      jac_eig_rot_valid,
    output cm_jac_rot_t  [  N_ANT/2-1:0]              jac_eig_rot,
    input  logic                                      eig_jac_step_done
);

  localparam int unsigned B = JAC_BLOCK;
  localparam int unsigned P = N_ANT / B;
  localparam int unsigned N_PROC = P * (P + 1) / 2;

  // STEP SCHEDULE (cycles from the start of a step)
  // The diagonal processor stops elaboration if this differs from its own pipeline depth.
  localparam int unsigned DIAG_LATENCY = 32;
  localparam int unsigned PAIR_CYCLES = 4;
  localparam int unsigned ROT_FIRST = DIAG_LATENCY + 1;
  localparam int unsigned BCAST_CYCLE = DIAG_LATENCY + 5;
  localparam int unsigned UPD_FIRST = DIAG_LATENCY + 6;
  localparam int unsigned UPD_BLOCKS = 16;
  localparam int unsigned UPD_LATENCY = 8;
  localparam int unsigned XCHG_CYCLE = UPD_FIRST + UPD_BLOCKS + UPD_LATENCY;
  localparam int unsigned STEP_CYCLES = XCHG_CYCLE + 1;
  localparam int unsigned CYCLE_W = $clog2(STEP_CYCLES);

  // INDEX MAPS
  function automatic int unsigned tri_index(input int unsigned row_block,
                                            input int unsigned col_block);
    return row_block * P - (row_block * (row_block - 1)) / 2 + (col_block - row_block);
  endfunction

  // Source position of position q in the exchange.
  function automatic int unsigned src_pos(input int unsigned q);
    if (q == 0) return 0;
    if (q == 2) return 1;
    if (q == N_ANT - 1) return N_ANT - 2;
    if (q % 2 == 0) return q - 2;
    return q + 2;
  endfunction

  function automatic cm_jac_cpx_t cpx_conj(input cm_jac_cpx_t x);
    cm_jac_cpx_t y;
    y.re = x.re;
    y.im = (x.im == {1'b1, {(JAC_A_W - 1) {1'b0}}}) ? {1'b0, {(JAC_A_W - 1) {1'b1}}} : -x.im;
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic               start_accept;
  logic               busy_q;
  logic               tail_q;
  logic               done_q;
  logic               eig_start_q;
  logic               quiet_q;
  logic [CYCLE_W-1:0] step_cycle_q;
  logic [        5:0] step_q;
  logic [        3:0] sweep_q;
  logic [        3:0] last_sweep_q;
  logic               step_end;
  logic               job_end;
  logic               running;

  assign start_accept = nrm_jac_start && ctl_all_enable && !ctl_all_soft_reset && !busy_q;
  assign running      = busy_q && !tail_q;
  assign step_end     = running && (step_cycle_q == CYCLE_W'(STEP_CYCLES - 1));
  assign job_end      = step_end && (step_q == 6'(N_ANT - 2)) && (sweep_q == last_sweep_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      tail_q       <= 1'b0;
      done_q       <= 1'b0;
      eig_start_q  <= 1'b0;
      quiet_q      <= 1'b0;
      step_cycle_q <= '0;
      step_q       <= '0;
      sweep_q      <= '0;
      last_sweep_q <= '0;
    end else begin
      eig_start_q <= start_accept;
      quiet_q     <= ctl_all_soft_reset && !busy_q;
      done_q      <= tail_q && eig_jac_step_done && !ctl_all_soft_reset;

      if (ctl_all_soft_reset || done_q) begin
        busy_q <= 1'b0;
        tail_q <= 1'b0;
      end else if (start_accept) begin
        busy_q       <= 1'b1;
        tail_q       <= 1'b0;
        step_cycle_q <= '0;
        step_q       <= '0;
        sweep_q      <= '0;
        last_sweep_q <= nrm_jac_sweeps - 4'd1;
      end else if (running) begin
        if (job_end) tail_q <= 1'b1;
        if (step_end) begin
          step_cycle_q <= '0;
          if (step_q == 6'(N_ANT - 2)) begin
            step_q  <= '0;
            sweep_q <= sweep_q + 4'd1;
          end else begin
            step_q <= step_q + 6'd1;
          end
        end else begin
          step_cycle_q <= step_cycle_q + CYCLE_W'(1);
        end
      end
    end
  end

  assign jac_busy      = busy_q;
  assign jac_sel_done  = done_q;
  assign jac_eig_start = eig_start_q;
  assign jac_ctl_quiet = quiet_q;

  // JOB MODE
  logic warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= 1'b0;
    else if (start_accept) warm_q <= trk_jac_warm;
  end

  assign jac_eig_warm = warm_q;

  // STEP STROBES
  logic       pair_valid;
  logic [1:0] pair_index;
  logic       rot_capture;
  logic [1:0] rot_index;
  logic       rot_bcast;
  logic       upd_valid;
  logic [3:0] upd_block;
  logic       exchange;

  assign pair_valid = running && (step_cycle_q < CYCLE_W'(PAIR_CYCLES));
  assign pair_index = step_cycle_q[1:0];
  assign rot_capture = running && (step_cycle_q >= CYCLE_W'(ROT_FIRST))
                       && (step_cycle_q < CYCLE_W'(ROT_FIRST + PAIR_CYCLES));
  assign rot_index = 2'(step_cycle_q - CYCLE_W'(ROT_FIRST));
  assign rot_bcast = running && (step_cycle_q == CYCLE_W'(BCAST_CYCLE));
  assign upd_valid   = running && (step_cycle_q >= CYCLE_W'(UPD_FIRST))
                       && (step_cycle_q < CYCLE_W'(UPD_FIRST + UPD_BLOCKS));
  assign upd_block = 4'(step_cycle_q - CYCLE_W'(UPD_FIRST));
  assign exchange = running && (step_cycle_q == CYCLE_W'(XCHG_CYCLE));

  // LOAD REGISTER
  logic         load_valid_q;
  cm_jac_load_t load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_valid_q <= 1'b0;
    else load_valid_q <= nrm_jac_load_valid && !busy_q && !start_accept && !ctl_all_soft_reset;
  end

  always_ff @(posedge clk) begin
    if (nrm_jac_load_valid) load_q <= nrm_jac_load;
  end

  // ---------------------------------------------------------------------------
  // PROCESSORS
  // ---------------------------------------------------------------------------
  cm_jac_cpx_t [N_PROC-1:0][B*B-1:0] proc_entry;
  cm_jac_cpx_t [N_PROC-1:0][B*B-1:0] proc_xchg;
  cm_jac_rot_t [     P-1:0][    3:0] diag_rot;
  logic        [     P-1:0]          diag_rot_valid;

  for (genvar i = 0; i < P; i++) begin : g_prow
    for (genvar j = i; j < P; j++) begin : g_pcol
      localparam int unsigned IDX = tri_index(i, j);

      cm_jacobi_proc #(
          .ROW_BLOCK(i),
          .COL_BLOCK(j)
      ) u_proc (
          .clk                (clk),
          .rst_n              (rst_n),
          .arr_proc_flush     (ctl_all_soft_reset),
          .arr_proc_load_valid(load_valid_q),
          .arr_proc_load      (load_q),
          .arr_proc_rot_bcast (rot_bcast),
          .arr_proc_rot_row   (diag_rot[i]),
          .arr_proc_rot_col   (diag_rot[j]),
          .arr_proc_upd_valid (upd_valid),
          .arr_proc_upd_block (upd_block),
          .arr_proc_exchange  (exchange),
          .arr_proc_xchg      (proc_xchg[IDX]),
          .proc_arr_entry     (proc_entry[IDX])
      );

      // EXCHANGE NETWORK
      // An entry whose source falls below the diagonal takes the conjugate of the
      // held transpose entry.
      for (genvar r = 0; r < B; r++) begin : g_xr
        for (genvar c = 0; c < B; c++) begin : g_xc
          localparam int unsigned SRC_P = src_pos(B * i + r);
          localparam int unsigned SRC_Q = src_pos(B * j + c);

          if (i == j && r > c) begin : g_lower
            assign proc_xchg[IDX][B*r+c] = '0;
          end else if (SRC_P <= SRC_Q) begin : g_direct
            assign proc_xchg[IDX][B*r+c] = proc_entry[tri_index(
                SRC_P/B, SRC_Q/B
            )][B*(SRC_P%B)+(SRC_Q%B)];
          end else begin : g_conj
            assign proc_xchg[IDX][B*r+c] = cpx_conj(
                proc_entry[tri_index(SRC_Q/B, SRC_P/B)][B*(SRC_Q%B)+(SRC_P%B)]
            );
          end
        end
      end
    end

    // DIAGONAL PAIRS
    localparam int unsigned DIDX = tri_index(i, i);
    cm_jac_pair_t [3:0] pair;

    for (genvar m = 0; m < 4; m++) begin : g_pair
      assign pair[m].a = proc_entry[DIDX][B*(2*m)+2*m].re;
      assign pair[m].d = proc_entry[DIDX][B*(2*m+1)+2*m+1].re;
      assign pair[m].b = proc_entry[DIDX][B*(2*m)+2*m+1];
    end

    cm_jacobi_proc_pair #(
        .DIAG_LATENCY(DIAG_LATENCY)
    ) u_pair (
        .clk                 (clk),
        .rst_n               (rst_n),
        .arr_proc_pair_valid (pair_valid),
        .arr_proc_pair_index (pair_index),
        .arr_proc_pair       (pair),
        .arr_proc_rot_capture(rot_capture),
        .arr_proc_rot_index  (rot_index),
        .proc_arr_rot        (diag_rot[i]),
        .proc_arr_rot_valid  (diag_rot_valid[i])
    );

    // RESULTS
    for (genvar r = 0; r < B; r++) begin : g_diag_out
      assign jac_sel_diag[B*i+r] = proc_entry[DIDX][B*r+r].re;
    end

    for (genvar m = 0; m < 4; m++) begin : g_eig_rot
      assign jac_eig_rot[4*i+m] = diag_rot[i][m];
    end

    // Entries below the diagonal of a diagonal block are constant zero.
    logic unused_lower;
    always_comb begin
      unused_lower = 1'b0;
      for (int r = 1; r < B; r++) begin
        for (int c = 0; c < r; c++) unused_lower ^= ^proc_entry[DIDX][B*r+c];
      end
    end
  end

  assign jac_eig_rot_valid = rot_bcast;

  logic unused_diag_valid;
  assign unused_diag_valid = ^diag_rot_valid;

endmodule
