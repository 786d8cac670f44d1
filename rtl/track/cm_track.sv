// Tracking transform, which loads Vt^H Rn Vt into the Jacobi array in a warm job and keeps the V store.
module cm_track
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ctl_all_soft_reset,
    output logic                         trk_ctl_quiet,
    // job
    input  logic                         seq_trk_warm,
    input  logic         [SUBBAND_W-1:0] seq_trk_subband,
    input  logic         [          1:0] seq_trk_sweeps,
    // normalizer
    input  logic                         nrm_trk_load_valid,
    input  cm_jac_load_t                 nrm_trk_load,
    input  logic                         nrm_trk_start,
    input  logic         [          3:0] nrm_trk_sweeps,
    // Jacobi array
    output logic                         trk_jac_load_valid,
    output cm_jac_load_t                 trk_jac_load,
    output logic                         trk_jac_start,
    output logic         [          3:0] trk_jac_sweeps,
    output logic                         trk_jac_warm,
    // eigenvector array
    output logic                         trk_eig_load_valid,
    output logic         [          5:0] trk_eig_load_row,
    output cm_jac_cpx_t  [    N_ANT-1:0] trk_eig_load_data,
    input  logic                         seq_trk_wb_start,
    output logic         [          5:0] trk_eig_rd_row,
    input  cm_jac_cpx_t  [    N_ANT-1:0] eig_trk_row,
    output logic                         trk_seq_wb_done,
    // tracking loss
    input  logic         [    N_ANT-1:0] seq_trk_mask,
    output logic signed  [TRK_ENERGY_W-1:0] trk_sel_energy
);

  localparam int unsigned LANES = JAC_LOAD_LANES;
  localparam int unsigned P = N_ANT / JAC_BLOCK;
  localparam int unsigned BEATS = LANES * P * (P + 1) / 2;
  localparam int unsigned PASS_ROWS = N_ANT / LANES;  // accumulator rows in phase 2
  localparam int unsigned PASS_ROW_W = $clog2(PASS_ROWS);
  localparam int unsigned CHUNKS = LANES;  // row chunks of PASS_ROWS rows
  localparam int unsigned ROW_W = 6;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned CHUNK_W = 3;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned BEAT_INDEX_W = $clog2(BEATS + 1);
  localparam int unsigned STORE_DEPTH = SUBBAND_MAX * N_ANT;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned ROW_ADDR_W = $clog2(N_ANT);
  localparam int unsigned B_W = TRK_T_W;

  typedef struct packed {
    logic signed [B_W-1:0] re;
    logic signed [B_W-1:0] im;
  } trk_t_cpx_t;

  typedef enum logic [2:0] {
    TRK_IDLE,
    TRK_CAPTURE,
    TRK_PHASE1,
    TRK_GAP,
    TRK_PHASE2,
    TRK_DRAIN,
    TRK_WBACK
  } trk_state_e;

  // Beat index of (row, col_group) in the normalizer's order
  function automatic logic [BEAT_INDEX_W-1:0] beat_index(input logic [ROW_W-1:0] row,
                                                         input logic [GROUP_W-1:0] group);
    logic [BEAT_INDEX_W-1:0] block;
    logic [BEAT_INDEX_W-1:0] below;
    block = BEAT_INDEX_W'(row >> 3);
    below = (BEAT_INDEX_W'(4) * block * (block - BEAT_INDEX_W'(1))) + block * BEAT_INDEX_W'(row[2:0]);
    return BEAT_INDEX_W'(row) * BEAT_INDEX_W'(P) - below + BEAT_INDEX_W'(group) - block;
  endfunction

  // ---------------------------------------------------------------------------
  // SOFT RESET
  // ---------------------------------------------------------------------------
  logic soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) soft_reset_s1 <= 1'b0;
    else soft_reset_s1 <= ctl_all_soft_reset;
  end

  assign trk_ctl_quiet = ctl_all_soft_reset && soft_reset_s1;

  // ---------------------------------------------------------------------------
  // JOB SEQUENCE
  // ---------------------------------------------------------------------------
  trk_state_e                    state;
  logic                          trk_idle;
  logic                          wb_active;
  logic                          capture_beat;
  logic       [BEAT_INDEX_W-1:0] capture_count;
  logic       [   SUBBAND_W-1:0] job_subband;
  logic       [  ROW_ADDR_W-1:0] outer;  // phase 1: row of T
  logic       [  ROW_ADDR_W-1:0] inner;  // phase 1: row of V, phase 2: row of V and T
  logic       [     CHUNK_W-1:0] chunk;
  logic       [     GROUP_W-1:0] group;
  logic                          issue;
  logic                          inner_last;
  logic                          outer_last;
  logic                          pass_last;
  logic                          phase_closing;
  logic                          t_write_s8;
  logic                          t_closing_s8;
  logic                          beat_closing;
  logic                          wb_read;
  logic                          wb_read_last;
  logic                          wb_write_s3;
  logic                          wb_write_last_s3;

  assign trk_idle = state == TRK_IDLE;
  assign wb_active = state == TRK_WBACK;
  assign capture_beat  = seq_trk_warm && nrm_trk_load_valid && !ctl_all_soft_reset &&
                         (trk_idle || state == TRK_CAPTURE);
  assign issue = (state == TRK_PHASE1) || (state == TRK_PHASE2);
  assign inner_last = inner == ROW_ADDR_W'(N_ANT - 1);
  assign outer_last = outer == ROW_ADDR_W'(N_ANT - 1);
  assign pass_last = (chunk == CHUNK_W'(CHUNKS - 1)) && (group == GROUP_W'(P - 1));
  assign phase_closing = inner_last && ((state == TRK_PHASE1) ? outer_last : pass_last);
  assign wb_read = wb_active && !wb_read_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= TRK_IDLE;
      capture_count <= '0;
      job_subband   <= '0;
      outer         <= '0;
      inner         <= '0;
      chunk         <= '0;
      group         <= '0;
      wb_read_last  <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      state <= TRK_IDLE;
    end else begin
      case (state)
        TRK_IDLE: begin
          capture_count <= BEAT_INDEX_W'(capture_beat);
          inner         <= '0;
          outer         <= '0;
          wb_read_last  <= 1'b0;
          if (capture_beat) begin
            state       <= TRK_CAPTURE;
            job_subband <= seq_trk_subband;
          end else if (seq_trk_wb_start) begin
            state       <= TRK_WBACK;
            job_subband <= seq_trk_subband;
          end
        end

        TRK_CAPTURE: begin
          if (capture_beat) capture_count <= capture_count + BEAT_INDEX_W'(1);
          if (nrm_trk_start) state <= TRK_PHASE1;
        end

        TRK_PHASE1: begin
          inner <= inner + ROW_ADDR_W'(1);
          if (inner_last) outer <= outer + ROW_ADDR_W'(1);
          if (phase_closing) state <= TRK_GAP;
        end

        // Phase 2 waits for the last row of T to be written, because the T
        // buffer has one port.
        TRK_GAP: begin
          chunk <= '0;
          group <= '0;
          if (t_write_s8 && t_closing_s8) state <= TRK_PHASE2;
        end

        TRK_PHASE2: begin
          inner <= inner + ROW_ADDR_W'(1);
          if (inner_last) begin
            if (group == GROUP_W'(P - 1)) begin
              chunk <= chunk + CHUNK_W'(1);
              group <= GROUP_W'(((32'(chunk) + 32'd1) * PASS_ROWS) >> 3);
            end else begin
              group <= group + GROUP_W'(1);
            end
          end
          if (phase_closing) state <= TRK_DRAIN;
        end

        TRK_DRAIN: begin
          if (beat_closing) state <= TRK_IDLE;
        end

        TRK_WBACK: begin
          if (wb_read) begin
            inner <= inner + ROW_ADDR_W'(1);
            if (inner_last) wb_read_last <= 1'b1;
          end
          if (wb_write_s3 && wb_write_last_s3) state <= TRK_IDLE;
        end

        default: state <= TRK_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  // Phase 1 reads Rn[r][c] from the upper triangle. Below the diagonal the
  // held entry Rn[c][r] is read and conjugated.
  typedef struct packed {
    logic                  phase2;
    logic                  last;     // last term of a row of T or of a pass
    logic                  closing;  // last term of the phase
    logic [ROW_ADDR_W-1:0] row;      // row of T in phase 1
    logic [CHUNK_W-1:0]    chunk;
    logic [GROUP_W-1:0]    group;
  } pass_tag_t;

  pass_tag_t                    tag_s0;
  logic                         upper_s0;
  logic      [BEAT_INDEX_W-1:0] rn_index_s0;
  logic      [      LANE_W-1:0] rn_lane_s0;

  assign upper_s0 = inner >= outer;

  always_comb begin
    tag_s0.phase2  = state == TRK_PHASE2;
    tag_s0.last    = inner_last;
    tag_s0.closing = phase_closing;
    tag_s0.row     = outer;
    tag_s0.chunk   = chunk;
    tag_s0.group   = group;
    if (upper_s0) begin
      rn_index_s0 = beat_index(ROW_W'(outer), GROUP_W'(inner >> 3));
      rn_lane_s0  = LANE_W'(inner);
    end else begin
      rn_index_s0 = beat_index(ROW_W'(inner), GROUP_W'(outer >> 3));
      rn_lane_s0  = LANE_W'(outer);
    end
  end

  // ---------------------------------------------------------------------------
  // RAMS
  // ---------------------------------------------------------------------------
  logic                           store_en;
  logic                           store_we;
  logic        [STORE_ADDR_W-1:0] store_addr;
  cm_jac_cpx_t [       N_ANT-1:0] store_wdata;
  cm_jac_cpx_t [       N_ANT-1:0] store_rdata;
  logic                           rn_en;
  logic                           rn_we;
  logic        [BEAT_INDEX_W-1:0] rn_addr;
  cm_jac_cpx_t [       LANES-1:0] rn_rdata;
  logic                           t_en;
  logic                           t_we;
  logic        [  ROW_ADDR_W-1:0] t_addr;
  trk_t_cpx_t  [       N_ANT-1:0] t_wdata;
  trk_t_cpx_t  [       N_ANT-1:0] t_rdata;
  logic        [  ROW_ADDR_W-1:0] wb_row_s3;
  cm_jac_cpx_t [       N_ANT-1:0] wb_data_s3;

  assign store_en    = issue || wb_write_s3;
  assign store_we    = wb_write_s3;
  assign store_addr  = wb_write_s3 ? {job_subband, wb_row_s3} : {job_subband, inner};
  assign store_wdata = wb_data_s3;

  cm_ram_1p #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(N_ANT * $bits(cm_jac_cpx_t))
  ) u_store (
      .clk  (clk),
      .en   (store_en),
      .we   (store_we),
      .addr (store_addr),
      .wdata(store_wdata),
      .rdata(store_rdata)
  );

  assign rn_en   = capture_beat || (state == TRK_PHASE1);
  assign rn_we   = capture_beat;
  assign rn_addr = capture_beat ? capture_count : rn_index_s0;

  cm_ram_1p #(
      .DEPTH(BEATS),
      .WIDTH(LANES * $bits(cm_jac_cpx_t))
  ) u_rn_buffer (
      .clk  (clk),
      .en   (rn_en),
      .we   (rn_we),
      .addr (rn_addr[$clog2(BEATS)-1:0]),
      .wdata(nrm_trk_load.entry),
      .rdata(rn_rdata)
  );

  cm_ram_1p #(
      .DEPTH(N_ANT),
      .WIDTH(N_ANT * $bits(trk_t_cpx_t))
  ) u_t_buffer (
      .clk  (clk),
      .en   (t_en),
      .we   (t_we),
      .addr (t_addr),
      .wdata(t_wdata),
      .rdata(t_rdata)
  );

  // ---------------------------------------------------------------------------
  // READ PIPELINE
  // ---------------------------------------------------------------------------
  (* keep *)logic        [           4:0] valid_pipe;  // s1 to s5
  logic                         first_s1;
  pass_tag_t                    tag_s1;
  (* keep *)pass_tag_t                    tag_s2;
  (* keep *)pass_tag_t                    tag_s3;
  (* keep *)pass_tag_t                    tag_s4;
  (* keep *)pass_tag_t                    tag_s5;
  logic                         upper_s1;
  logic        [    LANE_W-1:0] rn_lane_s1;
  cm_jac_cpx_t                  rn_entry_s1;
  logic                         eig_load_s1;
  logic        [ROW_ADDR_W-1:0] eig_row_s1;
  cm_jac_cpx_t [     N_ANT-1:0] v_row_s2;
  trk_t_cpx_t  [     N_ANT-1:0] t_row_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe         <= '0;
      trk_eig_load_valid <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      valid_pipe         <= '0;
      trk_eig_load_valid <= 1'b0;
    end else begin
      valid_pipe         <= {valid_pipe[3:0], issue};
      trk_eig_load_valid <= valid_pipe[0] && eig_load_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag_s1      <= tag_s0;
      first_s1    <= inner == '0;
      upper_s1    <= upper_s0;
      rn_lane_s1  <= rn_lane_s0;
      eig_load_s1 <= (state == TRK_PHASE1) && (outer == '0);
      eig_row_s1  <= inner;
    end
    if (valid_pipe[0]) begin
      tag_s2           <= tag_s1;
      v_row_s2         <= store_rdata;
      trk_eig_load_row <= 6'(eig_row_s1);
      if (tag_s1.phase2) t_row_s2 <= t_rdata;
    end
    if (valid_pipe[1]) tag_s3 <= tag_s2;
    if (valid_pipe[2]) tag_s4 <= tag_s3;
    if (valid_pipe[3]) tag_s5 <= tag_s4;
  end

  assign rn_entry_s1       = rn_rdata[rn_lane_s1];
  assign trk_eig_load_data = v_row_s2;

  // ---------------------------------------------------------------------------
  // MULTIPLY-ACCUMULATORS
  // ---------------------------------------------------------------------------
  // Each group of eight accumulators takes its control from stage 1 and keeps
  // its own copy of the later stages, which avoids one register driving all
  // N_ANT accumulators.
  localparam int unsigned GROUPS = N_ANT / LANES;

  logic                   low_en_s5;
  (* keep *)logic       [      3:1] end_pipe;  // s6 to s8
  (* keep *)pass_tag_t              tag_s6;
  (* keep *)pass_tag_t              tag_s7;
  pass_tag_t              tag_s8;
  trk_t_cpx_t [N_ANT-1:0] result_s8;

  assign low_en_s5 = valid_pipe[4] && tag_s5.last;

  for (genvar m = 0; m < GROUPS; m++) begin : g_group
    cm_track_group #(
        .N_ANT(N_ANT),
        .GROUP(m)
    ) u_group (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctl_all_soft_reset(ctl_all_soft_reset),
        .valid_s1          (valid_pipe[0]),
        .first_s1          (first_s1),
        .upper_s1          (upper_s1),
        .phase2_s1         (tag_s1.phase2),
        .last_s1           (tag_s1.last),
        .chunk_s1          (tag_s1.chunk),
        .t_group_s1        (tag_s1.group),
        .rn_entry_s1       (rn_entry_s1),
        .v_row_s2          (v_row_s2),
        .t_row_s2          (t_row_s2),
        .result_s8         (result_s8[LANES*m+:LANES])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_pipe <= '0;
    else if (ctl_all_soft_reset) end_pipe <= '0;
    else end_pipe <= {end_pipe[2:1], low_en_s5};
  end

  // The row-end flag has done its work once the sum is resolved.
  logic unused_tag_last;
  assign unused_tag_last = tag_s8.last;

  always_ff @(posedge clk) begin
    if (low_en_s5) tag_s6 <= tag_s5;
    if (end_pipe[1]) tag_s7 <= tag_s6;
    if (end_pipe[2]) tag_s8 <= tag_s7;
  end

  // ---------------------------------------------------------------------------
  // T BUFFER
  // ---------------------------------------------------------------------------
  assign t_write_s8   = end_pipe[3] && !tag_s8.phase2;
  assign t_closing_s8 = tag_s8.closing;
  assign t_en         = t_write_s8 || (state == TRK_PHASE2);
  assign t_we         = t_write_s8;
  assign t_addr       = t_write_s8 ? tag_s8.row : inner;
  assign t_wdata      = result_s8;

  // ---------------------------------------------------------------------------
  // A0 BEATS
  // ---------------------------------------------------------------------------
  logic                          emit;
  logic         [PASS_ROW_W-1:0] emit_row;  // row within the pass
  logic         [   CHUNK_W-1:0] emit_chunk;
  logic         [   GROUP_W-1:0] emit_group;
  logic                          emit_closing;
  logic                          emit_last;
  logic                          own_load_valid;
  cm_jac_load_t                  own_load;
  logic                          start_pending;
  logic                          own_start;

  assign emit_last    = emit_row == PASS_ROW_W'(PASS_ROWS - 1);
  assign beat_closing = emit && emit_last && emit_closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit           <= 1'b0;
      own_load_valid <= 1'b0;
      start_pending  <= 1'b0;
      own_start      <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      emit           <= 1'b0;
      own_load_valid <= 1'b0;
      start_pending  <= 1'b0;
      own_start      <= 1'b0;
    end else begin
      own_load_valid <= emit;
      start_pending  <= beat_closing;
      own_start      <= start_pending;
      if (end_pipe[3] && tag_s8.phase2) emit <= 1'b1;
      else if (emit_last) emit <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (end_pipe[3] && tag_s8.phase2) begin
      emit_row     <= '0;
      emit_chunk   <= tag_s8.chunk;
      emit_group   <= tag_s8.group;
      emit_closing <= tag_s8.closing;
    end else if (emit) begin
      emit_row <= emit_row + PASS_ROW_W'(1);
    end
  end

  // Lanes below the diagonal are zero, and so is the diagonal's imaginary part
  always_ff @(posedge clk) begin
    if (emit) begin
      logic [ROW_W-1:0] row;
      row = ROW_W'(emit_chunk) * ROW_W'(PASS_ROWS) + ROW_W'(emit_row);
      own_load.row       <= row;
      own_load.col_group <= emit_group;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        trk_t_cpx_t entry;
        logic [ROW_W:0] column;
        entry  = result_s8[{emit_row, LANE_W'(lane)}];
        column = {emit_group, 3'b000} + (ROW_W + 1)'(lane);
        own_load.entry[lane].re <= (column < {1'b0, row}) ? '0 : JAC_A_W'(entry.re);
        own_load.entry[lane].im <= (column <= {1'b0, row}) ? '0 : JAC_A_W'(entry.im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // JACOBI ARRAY OUTPUTS
  // ---------------------------------------------------------------------------
  // A cold job passes the normalizer through without a register, so that it
  // keeps its cycles and bits.
  assign trk_jac_load_valid = seq_trk_warm ? own_load_valid : nrm_trk_load_valid;
  assign trk_jac_load       = seq_trk_warm ? own_load : nrm_trk_load;
  assign trk_jac_start      = seq_trk_warm ? own_start : nrm_trk_start;
  assign trk_jac_sweeps     = seq_trk_warm ? {2'b00, seq_trk_sweeps} : nrm_trk_sweeps;
  assign trk_jac_warm       = seq_trk_warm;

  cm_track_energy #(
      .N_ANT(N_ANT)
  ) u_energy (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .trk_jac_load_valid(trk_jac_load_valid),
      .trk_jac_load      (trk_jac_load),
      .trk_jac_start     (trk_jac_start),
      .trk_jac_warm      (trk_jac_warm),
      .seq_trk_mask      (seq_trk_mask),
      .trk_sel_energy    (trk_sel_energy)
  );

  // ---------------------------------------------------------------------------
  // WRITE-BACK
  // ---------------------------------------------------------------------------
  // Rows come back from the eigenvector array two cycles after the address and
  // are written one cycle later.
  logic [           1:0] wb_read_pipe;
  logic [           1:0] wb_last_pipe;
  logic [ROW_ADDR_W-1:0] wb_row_s1;
  logic [ROW_ADDR_W-1:0] wb_row_s2;

  // The row address port has a counter of its own that steps with inner, so
  // that a flop with no other load drives the eigenvector processors.
  (* keep *)logic [ROW_ADDR_W-1:0] rd_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_row <= '0;
    end else if (!ctl_all_soft_reset) begin
      if (trk_idle) rd_row <= '0;
      else if (issue || wb_read) rd_row <= rd_row + ROW_ADDR_W'(1);
    end
  end

  assign trk_eig_rd_row = 6'(rd_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_read_pipe    <= '0;
      wb_write_s3     <= 1'b0;
      trk_seq_wb_done <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      wb_read_pipe    <= '0;
      wb_write_s3     <= 1'b0;
      trk_seq_wb_done <= 1'b0;
    end else begin
      wb_read_pipe    <= {wb_read_pipe[0], wb_read};
      wb_write_s3     <= wb_read_pipe[1];
      trk_seq_wb_done <= wb_write_s3 && wb_write_last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_read) begin
      wb_row_s1       <= inner;
      wb_last_pipe[0] <= inner_last;
    end
    if (wb_read_pipe[0]) begin
      wb_row_s2       <= wb_row_s1;
      wb_last_pipe[1] <= wb_last_pipe[0];
    end
    if (wb_read_pipe[1]) begin
      wb_row_s3        <= wb_row_s2;
      wb_write_last_s3 <= wb_last_pipe[1];
      wb_data_s3       <= eig_trk_row;
    end
  end

endmodule
