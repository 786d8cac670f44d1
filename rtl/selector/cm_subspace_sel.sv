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
    input  logic                         seq_sel_warm,
    output logic                         sel_seq_done,

    // capture test
    input  logic        [  TRK_COUNT_W-1:0] seq_sel_count,
    input  logic        [TRK_CAPTURE_W-1:0] seq_sel_capture_thr,
    input  logic signed [ TRK_ENERGY_W-1:0] trk_sel_energy,
    output logic                            sel_seq_loss,
    output logic        [        N_ANT-1:0] sel_seq_mask,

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

    // report record, held until the report writer takes it
    output logic                                       sel_ctl_rpt_valid,
    input  logic                                       ctl_sel_rpt_ready,
    output cm_report_header_t                          sel_ctl_rpt_header,
    output logic              [N_ANT-1:0][JAC_A_W-1:0] sel_ctl_rpt_eigen,
    output logic                                       sel_ctl_quiet
);

  localparam int unsigned LOG_N = $clog2(N_ANT);
  localparam int unsigned KEY_W = JAC_A_W + LOG_N;
  localparam int unsigned GROUPS = N_ANT / JAC_BLOCK;
  localparam int unsigned ITERATIONS = 18;
  localparam int unsigned VEC_W = JAC_V_W + 2;  // vectoring x and y
  localparam int unsigned ROT_W = 21;  // rotated unit p and q
  localparam int unsigned COEF_W = 19;  // c and s, Q1.17
  localparam int unsigned ELEM_W = 20;  // element rounded to Q2.18
  localparam int unsigned SPLIT = 10;  // both factors split here, the low parts unsigned
  localparam int unsigned QUARTER_W = 2 * SPLIT + 1;  // quarter product
  localparam int unsigned SUM_W = ELEM_W + COEF_W + 1;
  localparam logic signed [ROT_W-1:0] UNIT_START = ROT_W'(318375);  // 2^19 over the gain of 18 iterations
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1 << 17);

  // Beam schedule, in cycles of one beam period. The column of a beam is addressed in the last cycle of the
  // period before it, so that the raw column is registered before the magnitude of element 0 is taken.
  localparam int unsigned T_CAPTURE = EIG_RD_LAT - 1;
  localparam int unsigned T_START = T_CAPTURE + 1;
  localparam int unsigned T_ITER = T_START + 1;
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

  // A held record is discarded by the report writer during a soft reset, and quiet waits for that
  assign sel_ctl_quiet = ctl_all_soft_reset && soft_reset_s1 && !sel_ctl_rpt_valid;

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
  logic                            start_pending;
  logic                            run_start;
  logic                            running;
  logic                            job_end;
  logic        [       BEAM_W-1:0] beam;
  logic        [      COUNT_W-1:0] count;
  logic                            last_beam;
  logic        [              4:0] job_n_beam;
  logic                            job_write;
  logic        [   ABS_SLOT_W-1:0] job_abs_slot;
  logic signed [              6:0] job_shift;
  logic        [              3:0] job_sweeps;
  logic                            job_no_energy;
  logic                            job_restart;
  logic                            job_warm;
  logic        [  TRK_COUNT_W-1:0] job_count;
  logic        [TRK_CAPTURE_W-1:0] job_capture_thr;
  logic signed [ TRK_ENERGY_W-1:0] job_energy_prev;

  assign last_beam = (32'(beam) == N_BEAM - 1);
  assign job_end   = running && last_beam && 32'(count) == PERIOD - 1;

  // A job starts its beams only when the previous report has been taken, so the held record never changes
  assign run_start = !running && start_pending && sorted_ready && !sel_ctl_rpt_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sorted_ready  <= 1'b0;
      start_pending <= 1'b0;
      running       <= 1'b0;
      beam          <= '0;
      count         <= '0;
      sel_seq_done  <= 1'b0;
    end else begin
      sel_seq_done <= 1'b0;
      if (ctl_all_soft_reset) begin
        sorted_ready  <= 1'b0;
        start_pending <= 1'b0;
        running       <= 1'b0;
      end else begin
        if (jac_sel_done) sorted_ready <= 1'b0;
        else if (sort_out_valid) sorted_ready <= 1'b1;
        if (seq_sel_start) start_pending <= 1'b1;

        if (run_start) begin
          running       <= 1'b1;
          start_pending <= 1'b0;
          beam          <= '0;
          count         <= '0;
        end else if (running) begin
          if (32'(count) == PERIOD - 1) begin
            count <= '0;
            beam  <= beam + 1'b1;
            if (last_beam) begin
              running      <= 1'b0;
              sorted_ready <= 1'b0;
              sel_seq_done <= 1'b1;
            end
          end else begin
            count <= count + 1'b1;
          end
        end
      end
    end
  end

  // Job record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_n_beam        <= '0;
      job_write         <= 1'b0;
      sel_ws_wr_subband <= '0;
      sel_ws_wr_bank    <= 1'b0;
      job_abs_slot      <= '0;
      job_shift         <= '0;
      job_sweeps        <= '0;
      job_no_energy     <= 1'b0;
      job_restart       <= 1'b0;
      job_warm          <= 1'b0;
      job_count         <= '0;
      job_capture_thr   <= '0;
      job_energy_prev   <= '0;
    end else if (seq_sel_start) begin
      job_n_beam        <= seq_sel_n_beam;
      job_write         <= seq_sel_write;
      sel_ws_wr_subband <= seq_sel_subband;
      sel_ws_wr_bank    <= seq_sel_bank;
      job_abs_slot      <= seq_sel_abs_slot;
      job_shift         <= seq_sel_shift;
      job_sweeps        <= seq_sel_sweeps;
      job_no_energy     <= seq_sel_no_energy;
      job_restart       <= seq_sel_restart;
      job_warm          <= seq_sel_warm;
      job_count         <= seq_sel_count;
      job_capture_thr   <= seq_sel_capture_thr;
      job_energy_prev   <= trk_sel_energy;
    end
  end

  // ---------------------------------------------------------------------------
  // CAPTURE TEST
  // ---------------------------------------------------------------------------
  // One sorted value a cycle from the beam start. E_best sums the m largest, the mask takes the positions of
  // beams 0 to L - 1, and the scaled compare follows in two more stages, long before the last beam ends.
  localparam int unsigned TERMS = (N_ANT < BEAM_MAX) ? N_ANT : BEAM_MAX;
  localparam int unsigned TERM_W = $clog2(TERMS);
  localparam int unsigned SCALED_W = TRK_ENERGY_W + TRK_CAPTURE_W;
  localparam int unsigned CAPTURE_CYCLES = TERMS + 4;

  if (CAPTURE_CYCLES >= N_BEAM * PERIOD) begin : g_bad_capture
    $error("cm_subspace_sel: the capture test needs %0d cycles of the beam schedule", CAPTURE_CYCLES);
  end

  logic                           term_run;
  logic        [      TERM_W-1:0] term_index;
  logic                           term_valid_s1;
  logic                           term_last_s1;
  logic                           term_counted_s1;  // among the m largest
  logic                           term_beam_s1;  // written as a beam
  logic signed [     JAC_A_W-1:0] term_value_s1;
  logic        [       LOG_N-1:0] term_position_s1;
  logic                           best_done_s2;
  logic signed [TRK_ENERGY_W-1:0] energy_best_s2;
  logic                           scaled_valid_s3;
  logic signed [    SCALED_W-1:0] best_scaled_s3;
  logic signed [    SCALED_W-1:0] prev_scaled_s3;
  logic        [       KEY_W-1:0] term_key;

  assign term_key = sorted_key[term_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_run        <= 1'b0;
      term_index      <= '0;
      term_valid_s1   <= 1'b0;
      best_done_s2    <= 1'b0;
      scaled_valid_s3 <= 1'b0;
      sel_seq_loss    <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      term_run        <= 1'b0;
      term_valid_s1   <= 1'b0;
      best_done_s2    <= 1'b0;
      scaled_valid_s3 <= 1'b0;
    end else begin
      term_valid_s1   <= term_run;
      best_done_s2    <= term_valid_s1 && term_last_s1;
      scaled_valid_s3 <= best_done_s2;

      if (run_start) begin
        term_run     <= 1'b1;
        term_index   <= '0;
        sel_seq_loss <= 1'b0;
      end else if (term_run) begin
        term_index <= term_index + 1'b1;
        if (32'(term_index) == TERMS - 1) term_run <= 1'b0;
      end

      if (scaled_valid_s3) begin
        sel_seq_loss <= job_warm && !job_no_energy && (prev_scaled_s3 < best_scaled_s3);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (term_run) begin
      term_last_s1     <= 32'(term_index) == TERMS - 1;
      term_counted_s1  <= 32'(term_index) < 32'(job_count);
      term_beam_s1     <= (32'(term_index) < 32'(job_n_beam)) && (32'(term_index) < N_BEAM);
      term_value_s1    <= $signed({~term_key[KEY_W-1], term_key[KEY_W-2:LOG_N]});
      term_position_s1 <= ~term_key[LOG_N-1:0];
    end

    if (best_done_s2) begin
      best_scaled_s3 <= SCALED_W'(energy_best_s2) * SCALED_W'($signed({1'b0, job_capture_thr}));
      prev_scaled_s3 <= SCALED_W'(job_energy_prev) <<< TRK_CAPTURE_W;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_best_s2 <= '0;
      sel_seq_mask   <= '0;
    end else if (run_start) begin
      energy_best_s2 <= '0;
      sel_seq_mask   <= '0;
    end else if (term_valid_s1) begin
      if (term_counted_s1) energy_best_s2 <= energy_best_s2 + TRK_ENERGY_W'(term_value_s1);
      if (term_beam_s1) sel_seq_mask[term_position_s1] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT RECORD
  // ---------------------------------------------------------------------------
  cm_report_header_t header_next;

  always_comb begin
    header_next              = '0;
    header_next.abs_slot     = job_abs_slot;
    header_next.subband      = sel_ws_wr_subband;
    header_next.sweeps       = job_sweeps;
    header_next.exponent     = 8'(job_shift);
    header_next.no_energy    = job_no_energy;
    header_next.avg_replaced = job_restart;
    header_next.warm         = job_warm;
    header_next.track_loss   = sel_seq_loss;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_ctl_rpt_valid <= 1'b0;
    end else if (job_end && !ctl_all_soft_reset) begin
      sel_ctl_rpt_valid <= 1'b1;
    end else if (ctl_sel_rpt_ready) begin
      sel_ctl_rpt_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_end && !ctl_all_soft_reset) begin
      sel_ctl_rpt_header <= header_next;
      for (int unsigned p = 0; p < N_ANT; p++) begin
        sel_ctl_rpt_eigen[p] <= {~sorted_key[p][KEY_W-1], sorted_key[p][KEY_W-2:LOG_N]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COLUMN READ
  // ---------------------------------------------------------------------------
  logic [BEAM_W-1:0] read_beam;
  logic [ LOG_N-1:0] read_position;

  always_comb begin
    if (!running) read_beam = '0;
    else if (32'(count) == PERIOD - 1) read_beam = beam + 1'b1;
    else read_beam = beam;
  end

  // The beam after the last one reads a column that is never captured
  assign read_position  = ~sorted_key[read_beam][LOG_N-1:0];
  assign sel_eig_rd_col = (running || sorted_ready) ? 6'(read_position) : '0;

  // ---------------------------------------------------------------------------
  // PHASE OF ELEMENT ZERO
  // ---------------------------------------------------------------------------
  localparam int unsigned ITER_W = $clog2(ITERATIONS);

  cm_jac_cpx_t [ N_ANT-1:0] column;
  logic signed [ VEC_W-1:0] vector_x;
  logic signed [ VEC_W-1:0] vector_y;
  logic signed [ ROT_W-1:0] unit_p;
  logic signed [ ROT_W-1:0] unit_q;
  logic                     element_zero;
  logic                     iterating;
  logic signed [ VEC_W-1:0] start_x;
  logic signed [ VEC_W-1:0] start_y;
  logic                     start_negative;
  logic signed [ VEC_W-1:0] vector_x_next;
  logic signed [ VEC_W-1:0] vector_y_next;
  logic signed [ ROT_W-1:0] unit_p_next;
  logic signed [ ROT_W-1:0] unit_q_next;

  // Each of the four datapaths has its own copy of the shift count and of the direction (y < 0), so that no
  // register drives the shifters or adders of all four. One shared decode of the count missed the slow-corner
  // period.
  (* keep *)logic        [ITER_W-1:0] shift_copy     [4];
  (* keep *)logic                     negative_copy  [4];

  assign iterating      = running && 32'(count) >= T_ITER && 32'(count) < T_COEF;
  assign start_x        = VEC_W'(column[0].re);
  assign start_y        = VEC_W'(column[0].im);
  assign start_negative = start_x < 0;

  always_ff @(posedge clk) begin
    if (running && 32'(count) == T_CAPTURE) column <= eig_sel_col;

    if (running && 32'(count) == T_START) begin
      element_zero <= (column[0].re == '0) && (column[0].im == '0);
      vector_x     <= start_negative ? -start_x : start_x;
      vector_y     <= start_negative ? -start_y : start_y;
      unit_p       <= start_negative ? -UNIT_START : UNIT_START;
      unit_q       <= '0;
      for (int unsigned copy = 0; copy < 4; copy++) begin
        shift_copy[copy]    <= '0;
        negative_copy[copy] <= start_negative ? (start_y > 0) : (start_y < 0);
      end
    end else if (iterating) begin
      vector_x <= vector_x_next;
      vector_y <= vector_y_next;
      unit_p   <= unit_p_next;
      unit_q   <= unit_q_next;
      for (int unsigned copy = 0; copy < 4; copy++) begin
        shift_copy[copy]    <= shift_copy[copy] + 1'b1;
        negative_copy[copy] <= vector_y_next[VEC_W-1];
      end
    end
  end

  // d = +1 for y >= 0: x + (y >>> i), y - (x >>> i), p + (q >>> i), q - (p >>> i), the signs swapped for d = -1
  cm_add_select #(
      .WIDTH(VEC_W)
  ) u_x_add (
      .a       (vector_x),
      .b       (VEC_W'(vector_y >>> shift_copy[0]) ^ {VEC_W{negative_copy[0]}}),
      .carry_in(negative_copy[0]),
      .sum     (vector_x_next)
  );

  cm_add_select #(
      .WIDTH(VEC_W)
  ) u_y_add (
      .a       (vector_y),
      .b       (VEC_W'(vector_x >>> shift_copy[1]) ^ {VEC_W{!negative_copy[1]}}),
      .carry_in(!negative_copy[1]),
      .sum     (vector_y_next)
  );

  cm_add_select #(
      .WIDTH(ROT_W)
  ) u_p_add (
      .a       (unit_p),
      .b       (ROT_W'(unit_q >>> shift_copy[2]) ^ {ROT_W{negative_copy[2]}}),
      .carry_in(negative_copy[2]),
      .sum     (unit_p_next)
  );

  cm_add_select #(
      .WIDTH(ROT_W)
  ) u_q_add (
      .a       (unit_q),
      .b       (ROT_W'(unit_p >>> shift_copy[3]) ^ {ROT_W{!negative_copy[3]}}),
      .carry_in(!negative_copy[3]),
      .sum     (unit_q_next)
  );

  // Coefficients, one copy for each lane of the multipliers
  (* keep *)logic signed [COEF_W-1:0] coef_c[JAC_BLOCK];
  (* keep *)logic signed [COEF_W-1:0] coef_s[JAC_BLOCK];

  always_ff @(posedge clk) begin
    if (running && 32'(count) == T_COEF) begin
      logic signed [ROT_W-1:0] sum_p;
      logic signed [ROT_W-1:0] sum_q;
      sum_p = unit_p + ROT_W'(2);
      sum_q = unit_q + ROT_W'(2);
      for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
        coef_c[lane] <= element_zero ? COEF_ONE : COEF_W'(sum_p >>> 2);
        coef_s[lane] <= element_zero ? '0 : COEF_W'(sum_q >>> 2);
      end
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

  // Both factors are split at bit SPLIT, so every multiplier is at most 11 x 11. A whole 20 x 19 product, and
  // even a 20 x 10 half, missed the slow-corner period.
  typedef struct packed {
    logic signed [QUARTER_W-1:0] hh;
    logic signed [QUARTER_W-1:0] hl;  // high part of the element, low part of the coefficient
    logic signed [QUARTER_W-1:0] lh;
    logic signed [QUARTER_W-1:0] ll;
  } quarters_t;

  function automatic quarters_t quarter_products(input logic signed [ELEM_W-1:0] element,
                                                 input logic signed [COEF_W-1:0] coef);
    quarters_t result;
    result.hh = QUARTER_W'($signed(element[ELEM_W-1:SPLIT]) * $signed(coef[COEF_W-1:SPLIT]));
    result.hl = QUARTER_W'($signed(element[ELEM_W-1:SPLIT]) * $signed({1'b0, coef[SPLIT-1:0]}));
    result.lh = QUARTER_W'($signed({1'b0, element[SPLIT-1:0]}) * $signed(coef[COEF_W-1:SPLIT]));
    result.ll = QUARTER_W'($signed({1'b0, element[SPLIT-1:0]}) * $signed({1'b0, coef[SPLIT-1:0]}));
    return result;
  endfunction

  logic                      group_valid_s1;
  logic                      group_valid_s2;
  logic        [GROUP_W-1:0] group_s1;
  logic        [GROUP_W-1:0] group_s2;
  logic        [GROUP_W-1:0] group_index;
  (* keep *)logic signed [ ELEM_W-1:0] reduced_s1     [JAC_BLOCK][4];  // one copy for each product
  quarters_t                 product_s2     [JAC_BLOCK][4];
  logic        [  SUM_W-1:0] total          [JAC_BLOCK][2];  // rounded sums before the shift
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
          reduced_s1[lane][part]   <= ELEM_W'(rounded);
          reduced_s1[lane][part+2] <= ELEM_W'(rounded);
        end
      end
    end

    // Quarter products with c + js: r_re c, r_im s, r_re s, r_im c
    if (group_valid_s1) begin
      for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
        product_s2[lane][0] <= quarter_products(reduced_s1[lane][0], coef_c[lane]);
        product_s2[lane][1] <= quarter_products(reduced_s1[lane][1], coef_s[lane]);
        product_s2[lane][2] <= quarter_products(reduced_s1[lane][2], coef_s[lane]);
        product_s2[lane][3] <= quarter_products(reduced_s1[lane][3], coef_c[lane]);
      end
    end

    // Round to Q1.15 and saturate into the beam word
    if (group_valid_s2) begin
      for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
        logic signed [SUM_W-1:0] sum[2];
        logic signed [IQ_W-1:0] weight[2];
        sum[0] = $signed(total[lane][0]) >>> 20;
        sum[1] = $signed(total[lane][1]) >>> 20;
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

  // A product is ((hh << SPLIT) + hl + lh << SPLIT) + ll, and the low quarter fits below the high one, so the two
  // are joined rather than added. The three terms of r_re c and r_im s (or r_re s and r_im c) and the rounding
  // constant go through four carry-save levels to one carry-select adder. A subtracted product is added inverted,
  // with three more in the constant.
  localparam logic [SUM_W-1:0] ROUND_HALF = SUM_W'(1 << 19);

  function automatic logic [2*SUM_W-1:0] carry_save(input logic [SUM_W-1:0] x, input logic [SUM_W-1:0] y,
                                                    input logic [SUM_W-1:0] z);
    return {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
  endfunction

  function automatic logic [3*SUM_W-1:0] product_terms(input quarters_t quarters, input bit negate);
    logic [SUM_W-1:0] outer;
    logic [SUM_W-1:0] high_cross;
    logic [SUM_W-1:0] low_cross;
    outer      = {SUM_W'(quarters.hh[2*SPLIT-1:0]) << (2 * SPLIT)} | SUM_W'(quarters.ll[2*SPLIT-1:0]);
    high_cross = SUM_W'(quarters.hl) <<< SPLIT;
    low_cross  = SUM_W'(quarters.lh) <<< SPLIT;
    return {outer, high_cross, low_cross} ^ {(3 * SUM_W) {negate}};
  endfunction

  for (genvar lane = 0; lane < JAC_BLOCK; lane++) begin : g_sum
    for (genvar part = 0; part < 2; part++) begin : g_part
      localparam bit SUBTRACT = (part == 0);  // r_im s is subtracted from the real part
      localparam int unsigned LEFT = (part == 0) ? 0 : 2;  // r_re c or r_re s
      localparam int unsigned RIGHT = (part == 0) ? 1 : 3;  // r_im s or r_im c
      localparam logic [SUM_W-1:0] CONSTANT = ROUND_HALF + (SUBTRACT ? SUM_W'(3) : '0);

      logic [  SUM_W-1:0] term    [7];
      logic [2*SUM_W-1:0] level_a [2];
      logic [2*SUM_W-1:0] level_b;
      logic [2*SUM_W-1:0] level_c;
      logic [2*SUM_W-1:0] level_d;

      assign {term[0], term[1], term[2]} = product_terms(product_s2[lane][LEFT], 1'b0);
      assign {term[3], term[4], term[5]} = product_terms(product_s2[lane][RIGHT], SUBTRACT);
      assign term[6] = CONSTANT;
      assign level_a[0] = carry_save(term[0], term[1], term[2]);
      assign level_a[1] = carry_save(term[3], term[4], term[5]);
      assign level_b = carry_save(level_a[0][SUM_W-1:0], level_a[0][2*SUM_W-1:SUM_W], level_a[1][SUM_W-1:0]);
      assign level_c = carry_save(level_b[SUM_W-1:0], level_b[2*SUM_W-1:SUM_W], level_a[1][2*SUM_W-1:SUM_W]);
      assign level_d = carry_save(level_c[SUM_W-1:0], level_c[2*SUM_W-1:SUM_W], term[6]);

      cm_add_select #(
          .WIDTH(SUM_W)
      ) u_add (
          .a       (level_d[SUM_W-1:0]),
          .b       (level_d[2*SUM_W-1:SUM_W]),
          .carry_in(1'b0),
          .sum     (total[lane][part])
      );
    end
  end

  // The top bit of the high and of the low quarter is a sign or zero copy.
  logic unused_quarters;

  always_comb begin
    unused_quarters = 1'b0;
    for (int unsigned lane = 0; lane < JAC_BLOCK; lane++) begin
      for (int unsigned product = 0; product < 4; product++) begin
        unused_quarters ^= product_s2[lane][product].hh[QUARTER_W-1] ^ product_s2[lane][product].ll[QUARTER_W-1];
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
