// Eigenvalue sort, phase normalization and quantization of the dominant eigenvectors.
module cm_subspace_sel
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT      = 64,
    parameter  int unsigned N_BEAM     = 16,
    parameter  int unsigned EIG_RD_LAT = 2,
    localparam int unsigned BEAM_W     = $clog2(BEAM_MAX)
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_soft_reset,

    // job parameters from the sequencer
    input  logic                         seq_sel_start,
    input  logic        [ SUBBAND_W-1:0] seq_sel_subband,
    input  logic                         seq_sel_bank,
    input  logic        [           4:0] seq_sel_n_beam,
    input  logic                         seq_sel_write,
    input  logic        [ABS_SLOT_W-1:0] seq_sel_abs_slot,
    input  logic signed [           6:0] seq_sel_shift,
    input  logic        [           3:0] seq_sel_sweeps,
    input  logic                         seq_sel_no_energy,
    input  logic                         seq_sel_restart,
    output logic                         sel_seq_done,

    // Jacobi and eigenvector arrays
    input  logic                                 jac_sel_done,
    input  logic        [N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag,
    output logic        [      5:0]              sel_eig_rd_col,
    input  cm_jac_cpx_t [N_ANT-1:0]              eig_sel_col,

    // weight store
    output logic                            sel_ws_wr_valid,
    output logic [SUBBAND_W-1:0]            sel_ws_wr_subband,
    output logic                            sel_ws_wr_bank,
    output logic [   BEAM_W-1:0]            sel_ws_wr_beam,
    output logic [    N_ANT-1:0][CPX_W-1:0] sel_ws_wr_weights,

    // report record
    output logic                                      sel_ctl_report_valid,
    output logic        [ABS_SLOT_W-1:0]              sel_ctl_report_abs_slot,
    output logic        [ SUBBAND_W-1:0]              sel_ctl_report_subband,
    output logic signed [           6:0]              sel_ctl_report_shift,
    output logic        [           3:0]              sel_ctl_report_sweeps,
    output logic                                      sel_ctl_report_no_energy,
    output logic                                      sel_ctl_report_restart,
    output logic        [     N_ANT-1:0][JAC_A_W-1:0] sel_ctl_report_eigenvalues,
    output logic                                      sel_ctl_quiet
);

  localparam int unsigned LOG_N = $clog2(N_ANT);
  localparam int unsigned KEY_W = JAC_A_W + LOG_N;
  localparam int unsigned GROUPS = N_ANT / JAC_BLOCK;
  localparam int unsigned ITERATIONS = 18;
  localparam int unsigned VEC_W = JAC_V_W + 2;  // vectoring x and y
  localparam int unsigned ROT_W = 21;  // rotated unit p and q
  localparam int unsigned COEF_W = 19;  // c and s, Q1.17
  localparam int unsigned ELEM_W = 20;  // element rounded to Q2.18
  localparam int unsigned PROD_W = ELEM_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic signed [ROT_W-1:0] UNIT_START = ROT_W'(318375);  // 2^19 over the gain of 18 iterations
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1 << 17);

  // Beam schedule, in cycles of one beam period
  localparam int unsigned T_CAPTURE = EIG_RD_LAT;
  localparam int unsigned T_ITER = T_CAPTURE + 1;
  localparam int unsigned T_COEF = T_ITER + ITERATIONS;
  localparam int unsigned T_GROUP = T_COEF + 1;
  localparam int unsigned T_WRITE = T_GROUP + GROUPS + 2;
  localparam int unsigned PERIOD = T_WRITE + 1;
  localparam int unsigned COUNT_W = $clog2(PERIOD);

  logic soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) soft_reset_s1 <= 1'b0;
    else soft_reset_s1 <= ctl_all_soft_reset;
  end

  assign sel_ctl_quiet = ctl_all_soft_reset && soft_reset_s1;

  // ---------------------------------------------------------------------------
  // SORT
  // ---------------------------------------------------------------------------
  logic [N_ANT-1:0][KEY_W-1:0] sort_in_key;
  logic                        sort_out_valid;
  logic [N_ANT-1:0][KEY_W-1:0] sort_out_key;
  logic                        sort_in_valid;
  logic [N_ANT-1:0][KEY_W-1:0] sorted_key;
  logic                        sorted_ready;

  // Inverted sign, then inverted position so that equal values keep the lower position first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sort_in_valid <= 1'b0;
    else sort_in_valid <= jac_sel_done && !ctl_all_soft_reset;
  end

  always_ff @(posedge clk) begin
    if (jac_sel_done) begin
      for (int unsigned p = 0; p < N_ANT; p++) begin
        sort_in_key[p] <= {~jac_sel_diag[p][JAC_A_W-1], jac_sel_diag[p][JAC_A_W-2:0], ~LOG_N'(p)};
      end
    end
  end

  cm_bitonic_sort #(
      .N    (N_ANT),
      .KEY_W(KEY_W)
  ) u_sort (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctl_all_soft_reset),
      .in_valid (sort_in_valid),
      .in_key   (sort_in_key),
      .out_valid(sort_out_valid),
      .out_key  (sort_out_key)
  );

  always_ff @(posedge clk) begin
    if (sort_out_valid) sorted_key <= sort_out_key;
  end

  // ---------------------------------------------------------------------------
  // BEAM LOOP
  // ---------------------------------------------------------------------------
  logic               start_pending;
  logic               running;
  logic [ BEAM_W-1:0] beam;
  logic [COUNT_W-1:0] count;
  logic               last_beam;
  logic [        4:0] job_n_beam;
  logic               job_write;

  assign last_beam = (32'(beam) == N_BEAM - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sorted_ready         <= 1'b0;
      start_pending        <= 1'b0;
      running              <= 1'b0;
      beam                 <= '0;
      count                <= '0;
      sel_seq_done         <= 1'b0;
      sel_ctl_report_valid <= 1'b0;
    end else begin
      sel_seq_done         <= 1'b0;
      sel_ctl_report_valid <= 1'b0;
      if (ctl_all_soft_reset) begin
        sorted_ready  <= 1'b0;
        start_pending <= 1'b0;
        running       <= 1'b0;
      end else begin
        if (jac_sel_done) sorted_ready <= 1'b0;
        else if (sort_out_valid) sorted_ready <= 1'b1;
        if (seq_sel_start) start_pending <= 1'b1;

        if (!running && start_pending && sorted_ready) begin
          running       <= 1'b1;
          start_pending <= 1'b0;
          beam          <= '0;
          count         <= '0;
        end else if (running) begin
          if (32'(count) == PERIOD - 1) begin
            count <= '0;
            beam  <= beam + 1'b1;
            if (last_beam) begin
              running              <= 1'b0;
              sorted_ready         <= 1'b0;
              sel_seq_done         <= 1'b1;
              sel_ctl_report_valid <= 1'b1;
            end
          end else begin
            count <= count + 1'b1;
          end
        end
      end
    end
  end

  // Job record, also the report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_n_beam               <= '0;
      job_write                <= 1'b0;
      sel_ws_wr_subband        <= '0;
      sel_ws_wr_bank           <= 1'b0;
      sel_ctl_report_abs_slot  <= '0;
      sel_ctl_report_subband   <= '0;
      sel_ctl_report_shift     <= '0;
      sel_ctl_report_sweeps    <= '0;
      sel_ctl_report_no_energy <= 1'b0;
      sel_ctl_report_restart   <= 1'b0;
    end else if (seq_sel_start) begin
      job_n_beam               <= seq_sel_n_beam;
      job_write                <= seq_sel_write;
      sel_ws_wr_subband        <= seq_sel_subband;
      sel_ws_wr_bank           <= seq_sel_bank;
      sel_ctl_report_abs_slot  <= seq_sel_abs_slot;
      sel_ctl_report_subband   <= seq_sel_subband;
      sel_ctl_report_shift     <= seq_sel_shift;
      sel_ctl_report_sweeps    <= seq_sel_sweeps;
      sel_ctl_report_no_energy <= seq_sel_no_energy;
      sel_ctl_report_restart   <= seq_sel_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (running && last_beam && 32'(count) == PERIOD - 1) begin
      for (int unsigned p = 0; p < N_ANT; p++) begin
        sel_ctl_report_eigenvalues[p] <= {~sorted_key[p][KEY_W-1], sorted_key[p][KEY_W-2:LOG_N]};
      end
    end
  end

  logic [LOG_N-1:0] beam_position;

  assign beam_position  = ~sorted_key[beam][LOG_N-1:0];
  assign sel_eig_rd_col = running ? 6'(beam_position) : '0;

  // ---------------------------------------------------------------------------
  // PHASE OF ELEMENT ZERO
  // ---------------------------------------------------------------------------
  cm_jac_cpx_t [             N_ANT-1:0] column;
  logic signed [             VEC_W-1:0] vector_x;
  logic signed [             VEC_W-1:0] vector_y;
  logic signed [             ROT_W-1:0] unit_p;
  logic signed [             ROT_W-1:0] unit_q;
  logic                                 element_zero;
  logic signed [            COEF_W-1:0] coef_c;
  logic signed [            COEF_W-1:0] coef_s;
  logic        [$clog2(ITERATIONS)-1:0] iteration;

  assign iteration = ($clog2(ITERATIONS))'(32'(count) - T_ITER);

  always_ff @(posedge clk) begin
    if (running && 32'(count) == T_CAPTURE) begin
      logic signed [VEC_W-1:0] start_x;
      logic signed [VEC_W-1:0] start_y;
      start_x = VEC_W'(eig_sel_col[0].re);
      start_y = VEC_W'(eig_sel_col[0].im);
      column       <= eig_sel_col;
      element_zero <= (eig_sel_col[0].re == '0) && (eig_sel_col[0].im == '0);
      vector_x     <= (start_x < 0) ? -start_x : start_x;
      vector_y     <= (start_x < 0) ? -start_y : start_y;
      unit_p       <= (start_x < 0) ? -UNIT_START : UNIT_START;
      unit_q       <= '0;
    end

    if (running && 32'(count) >= T_ITER && 32'(count) < T_COEF) begin
      if (vector_y >= 0) begin
        vector_x <= vector_x + (vector_y >>> iteration);
        vector_y <= vector_y - (vector_x >>> iteration);
        unit_p   <= unit_p + (unit_q >>> iteration);
        unit_q   <= unit_q - (unit_p >>> iteration);
      end else begin
        vector_x <= vector_x - (vector_y >>> iteration);
        vector_y <= vector_y + (vector_x >>> iteration);
        unit_p   <= unit_p - (unit_q >>> iteration);
        unit_q   <= unit_q + (unit_p >>> iteration);
      end
    end

    if (running && 32'(count) == T_COEF) begin
      logic signed [ROT_W-1:0] sum_p;
      logic signed [ROT_W-1:0] sum_q;
      sum_p = unit_p + ROT_W'(2);
      sum_q = unit_q + ROT_W'(2);
      coef_c <= element_zero ? COEF_ONE : COEF_W'(sum_p >>> 2);
      coef_s <= element_zero ? '0 : COEF_W'(sum_q >>> 2);
    end
  end

  // ---------------------------------------------------------------------------
  // ROTATE AND QUANTIZE, EIGHT ELEMENTS A CYCLE
  // ---------------------------------------------------------------------------
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam logic signed [JAC_V_W:0] ELEM_MAX = (JAC_V_W + 1)'((1 << (ELEM_W - 1)) - 1);
  localparam logic signed [JAC_V_W:0] ELEM_MIN = -(JAC_V_W + 1)'(1 << (ELEM_W - 1));
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'((1 << (IQ_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] OUT_MIN = -SUM_W'(1 << (IQ_W - 1));

  logic                      group_valid_s1;
  logic                      group_valid_s2;
  logic        [GROUP_W-1:0] group_s1;
  logic        [GROUP_W-1:0] group_s2;
  logic        [GROUP_W-1:0] group_index;
  logic signed [ ELEM_W-1:0] reduced_s1     [JAC_BLOCK][2];
  logic signed [ PROD_W-1:0] product_s2     [JAC_BLOCK][4];
  logic                      beam_zero;

  assign group_index = GROUP_W'(32'(count) - T_GROUP);
  assign beam_zero   = (32'(beam) >= 32'(job_n_beam));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_s1 <= 1'b0;
      group_valid_s2 <= 1'b0;
      group_s1       <= '0;
      group_s2       <= '0;
    end else begin
      group_valid_s1 <= running && 32'(count) >= T_GROUP && 32'(count) < T_GROUP + GROUPS;
      group_valid_s2 <= group_valid_s1;
      group_s1       <= group_index;
      group_s2       <= group_s1;
    end
  end

  always_ff @(posedge clk) begin
    // Round to Q2.18
    if (running && 32'(count) >= T_GROUP && 32'(count) < T_GROUP + GROUPS) begin
      for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          logic signed [JAC_V_W-1:0] value;
          logic signed [  JAC_V_W:0] rounded;
          value   = (part == 0) ? column[JAC_BLOCK*group_index+lane].re : column[JAC_BLOCK*group_index+lane].im;
          rounded = ((JAC_V_W + 1)'(value) + (JAC_V_W + 1)'(1 << 11)) >>> 12;
          if (rounded > ELEM_MAX) rounded = ELEM_MAX;
          if (rounded < ELEM_MIN) rounded = ELEM_MIN;
          reduced_s1[lane][part] <= ELEM_W'(rounded);
        end
      end
    end

    // Products with c + js
    if (group_valid_s1) begin
      for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
        product_s2[lane][0] <= reduced_s1[lane][0] * coef_c;
        product_s2[lane][1] <= reduced_s1[lane][1] * coef_s;
        product_s2[lane][2] <= reduced_s1[lane][0] * coef_s;
        product_s2[lane][3] <= reduced_s1[lane][1] * coef_c;
      end
    end

    // Round to Q1.15 and saturate into the beam word
    if (group_valid_s2) begin
      for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
        logic signed [SUM_W-1:0] sum[2];
        logic signed [IQ_W-1:0] weight[2];
        sum[0] = (SUM_W'(product_s2[lane][0]) - SUM_W'(product_s2[lane][1]) + SUM_W'(1 << 19)) >>> 20;
        sum[1] = (SUM_W'(product_s2[lane][2]) + SUM_W'(product_s2[lane][3]) + SUM_W'(1 << 19)) >>> 20;
        for (int unsigned part = 0; part < 2; part++) begin
          if (sum[part] > OUT_MAX) weight[part] = IQ_W'(OUT_MAX);
          else if (sum[part] < OUT_MIN) weight[part] = IQ_W'(OUT_MIN);
          else weight[part] = IQ_W'(sum[part]);
          if (beam_zero) weight[part] = '0;
        end
        // Element 0 is made exactly real
        if (group_s2 == '0 && lane == 0) weight[1] = '0;
        sel_ws_wr_weights[JAC_BLOCK*group_s2+lane] <= {weight[1], weight[0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_ws_wr_valid <= 1'b0;
      sel_ws_wr_beam  <= '0;
    end else begin
      sel_ws_wr_valid <= running && !ctl_all_soft_reset && job_write && 32'(count) == T_WRITE - 1;
      sel_ws_wr_beam  <= beam;
    end
  end

endmodule
