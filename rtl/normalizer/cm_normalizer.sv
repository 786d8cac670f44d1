// Block-floating-point scaling of the averaged matrix and loading of the Jacobi array.
module cm_normalizer
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT   = 64,
    localparam int unsigned LANES   = 16,
    localparam int unsigned LANE_W  = 2 * MAC_ACC_W,
    localparam int unsigned TRACE_W = 55
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_soft_reset,

    input logic                        seq_nrm_start,
    input logic        [SUBBAND_W-1:0] seq_nrm_subband,
    input logic signed [  TRACE_W-1:0] seq_nrm_trace,
    input logic        [          3:0] seq_nrm_sweeps,

    output logic                             nrm_cov_rd_valid,
    output logic [SUBBAND_W-1:0]             nrm_cov_rd_subband,
    output logic [          7:0]             nrm_cov_rd_word,
    input  logic [  2*LANES-1:0][LANE_W-1:0] cov_nrm_rd_data,

    output logic               nrm_jac_load_valid,
    output cm_jac_load_t       nrm_jac_load,
    output logic               nrm_jac_start,
    output logic         [3:0] nrm_jac_sweeps,

    output logic              nrm_seq_done,
    output logic signed [6:0] nrm_seq_shift,
    output logic              nrm_seq_no_energy,
    output logic              nrm_ctl_quiet
);

  localparam int unsigned GROUPS = N_ANT / JAC_BLOCK;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned WIDE_W = MAC_ACC_W + 30;
  localparam int unsigned CLAMP_W = JAC_A_W + 2;
  localparam int unsigned TARGET_MSB = 29;  // trace lands in [2^29, 2^30)
  localparam logic signed [WIDE_W-1:0] WIDE_MAX = {{(WIDE_W - CLAMP_W + 1) {1'b0}}, {(CLAMP_W - 1) {1'b1}}};
  localparam logic signed [WIDE_W-1:0] WIDE_MIN = {{(WIDE_W - CLAMP_W + 1) {1'b1}}, {(CLAMP_W - 1) {1'b0}}};
  localparam logic signed [CLAMP_W-1:0] WORD_MAX = {{(CLAMP_W - JAC_A_W + 1) {1'b0}}, {(JAC_A_W - 1) {1'b1}}};
  localparam logic signed [CLAMP_W-1:0] WORD_MIN = {{(CLAMP_W - JAC_A_W + 1) {1'b1}}, {(JAC_A_W - 1) {1'b0}}};

  logic soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) soft_reset_s1 <= 1'b0;
    else soft_reset_s1 <= ctl_all_soft_reset;
  end

  assign nrm_ctl_quiet = ctl_all_soft_reset && soft_reset_s1;

  // ---------------------------------------------------------------------------
  // EXPONENT
  // ---------------------------------------------------------------------------
  logic                        trace_valid;
  logic signed [  TRACE_W-1:0] trace_value;
  logic        [SUBBAND_W-1:0] load_subband;
  logic        [          3:0] load_sweeps;
  logic        [    EXP_W-1:0] msb_index;
  logic                        issuing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_valid       <= 1'b0;
      trace_value       <= '0;
      load_subband      <= '0;
      load_sweeps       <= '0;
      msb_index         <= '0;
      nrm_seq_shift     <= '0;
      nrm_seq_no_energy <= 1'b0;
    end else begin
      trace_valid <= seq_nrm_start && !ctl_all_soft_reset;
      if (seq_nrm_start) begin
        trace_value  <= seq_nrm_trace;
        load_subband <= seq_nrm_subband;
        load_sweeps  <= seq_nrm_sweeps;
      end
      if (trace_valid) begin
        logic [EXP_W-1:0] index;
        index = '0;
        for (int unsigned b = 0; b < TRACE_W - 1; b++) begin
          if (trace_value[b]) index = EXP_W'(b);
        end
        if (trace_value <= 0) index = '0;
        msb_index         <= index;
        nrm_seq_shift     <= 7'(TARGET_MSB) - 7'(index);
        nrm_seq_no_energy <= (trace_value <= 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT SEQUENCE
  // ---------------------------------------------------------------------------
  logic [  ROW_W-1:0] row;
  logic [GROUP_W-1:0] group;
  logic [INDEX_W-1:0] row_start;  // entry index of (row, row)
  logic [INDEX_W-1:0] base;  // index that column 8*group would have
  logic               last_beat;

  assign base      = row_start + INDEX_W'({group, 3'b000}) - INDEX_W'(row);
  assign last_beat = (32'(row) == N_ANT - 1) && (32'(group) == GROUPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing   <= 1'b0;
      row       <= '0;
      group     <= '0;
      row_start <= '0;
    end else if (ctl_all_soft_reset) begin
      issuing <= 1'b0;
    end else if (trace_valid) begin
      issuing   <= 1'b1;
      row       <= '0;
      group     <= '0;
      row_start <= '0;
    end else if (issuing) begin
      if (32'(group) == GROUPS - 1) begin
        row       <= row + 1'b1;
        group     <= GROUP_W'((row + 1'b1) >> 3);
        row_start <= row_start + INDEX_W'(N_ANT) - INDEX_W'(row);
        if (last_beat) issuing <= 1'b0;
      end else begin
        group <= group + 1'b1;
      end
    end
  end

  assign nrm_cov_rd_valid   = issuing;
  assign nrm_cov_rd_subband = load_subband;
  assign nrm_cov_rd_word    = 8'(base >> 4);

  // ---------------------------------------------------------------------------
  // LANE SELECT, SHIFT AND ROUND
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic [GROUP_W-1:0] group;
    logic [3:0]         offset;
  } beat_tag_t;

  logic        [          3:0] beat_valid_pipe;  // read, data, select, shift
  beat_tag_t                   beat_tag_pipe                                 [             2];
  logic signed [MAC_ACC_W-1:0] select_s3                                     [JAC_LOAD_LANES] [2];
  logic signed [  CLAMP_W-1:0] shift_s4                                      [JAC_LOAD_LANES] [2];
  logic        [    ROW_W-1:0] row_s3;
  logic        [  GROUP_W-1:0] group_s3;
  logic        [    ROW_W-1:0] row_s4;
  logic        [  GROUP_W-1:0] group_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_pipe    <= '0;
      nrm_jac_load_valid <= 1'b0;
      nrm_jac_start      <= 1'b0;
      nrm_jac_sweeps     <= '0;
      nrm_seq_done       <= 1'b0;
    end else begin
      nrm_jac_start <= 1'b0;
      nrm_seq_done  <= 1'b0;
      if (ctl_all_soft_reset) begin
        beat_valid_pipe    <= '0;
        nrm_jac_load_valid <= 1'b0;
      end else begin
        beat_valid_pipe    <= {beat_valid_pipe[2:0], issuing};
        nrm_jac_load_valid <= beat_valid_pipe[3];
        if (nrm_jac_load_valid && nrm_jac_load.row == ROW_W'(N_ANT - 1) &&
            nrm_jac_load.col_group == GROUP_W'(GROUPS - 1)) begin
          nrm_jac_start  <= 1'b1;
          nrm_jac_sweeps <= load_sweeps;
          nrm_seq_done   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_tag_pipe[0] <= '{row: row, group: group, offset: base[3:0]};
    beat_tag_pipe[1] <= beat_tag_pipe[0];

    // Lanes below the diagonal are zero, and so is the diagonal's imaginary part
    if (beat_valid_pipe[1]) begin
      row_s3   <= beat_tag_pipe[1].row;
      group_s3 <= beat_tag_pipe[1].group;
      for (int unsigned lane = 0; lane < JAC_LOAD_LANES; lane++) begin
        logic [LANE_W-1:0] entry;
        logic [ROW_W:0]    column;
        entry  = cov_nrm_rd_data[5'(beat_tag_pipe[1].offset)+5'(lane)];
        column = {beat_tag_pipe[1].group, 3'b000} + (ROW_W + 1)'(lane);
        select_s3[lane][0] <= (column < {1'b0, beat_tag_pipe[1].row}) ? '0 : entry[MAC_ACC_W-1:0];
        select_s3[lane][1] <= (column <= {1'b0, beat_tag_pipe[1].row}) ? '0 : entry[LANE_W-1:MAC_ACC_W];
      end
    end

    // floor(x * 2^(30-m)), clamped to 34 bits
    if (beat_valid_pipe[2]) begin
      row_s4   <= row_s3;
      group_s4 <= group_s3;
      for (int unsigned lane = 0; lane < JAC_LOAD_LANES; lane++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          logic signed [WIDE_W-1:0] wide;
          wide = {select_s3[lane][part], 30'b0};
          wide = wide >>> msb_index;
          if (wide > WIDE_MAX) shift_s4[lane][part] <= CLAMP_W'(WIDE_MAX);
          else if (wide < WIDE_MIN) shift_s4[lane][part] <= CLAMP_W'(WIDE_MIN);
          else shift_s4[lane][part] <= CLAMP_W'(wide);
        end
      end
    end

    // Round half up and saturate to the Jacobi word
    if (beat_valid_pipe[3]) begin
      nrm_jac_load.row       <= row_s4;
      nrm_jac_load.col_group <= group_s4;
      for (int unsigned lane = 0; lane < JAC_LOAD_LANES; lane++) begin
        logic signed [CLAMP_W:0] rounded[2];
        for (int unsigned part = 0; part < 2; part++) begin
          rounded[part] = ((CLAMP_W + 1)'(shift_s4[lane][part]) + (CLAMP_W + 1)'(1)) >>> 1;
          if (rounded[part] > (CLAMP_W + 1)'(WORD_MAX)) rounded[part] = (CLAMP_W + 1)'(WORD_MAX);
          if (rounded[part] < (CLAMP_W + 1)'(WORD_MIN)) rounded[part] = (CLAMP_W + 1)'(WORD_MIN);
        end
        nrm_jac_load.entry[lane].re <= JAC_A_W'(rounded[0]);
        nrm_jac_load.entry[lane].im <= JAC_A_W'(rounded[1]);
      end
    end
  end

endmodule
