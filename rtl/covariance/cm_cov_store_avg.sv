// Averaging datapath of the covariance store, from the RAM read to the write-back and the trace.
module cm_cov_store_avg
  import cm_pkg::*;
#(
    parameter  int unsigned LANES      = 16,
    parameter  int unsigned WORD_IDX_W = 8,
    parameter  int unsigned TRACE_W    = 55,
    localparam int unsigned LANE_W     = 2 * MAC_ACC_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // word issued to the RAMs in this cycle
    input logic                  issue,
    input logic [WORD_IDX_W-1:0] issue_word,
    input logic                  issue_written,
    input logic [     LANES-1:0] issue_diagonal,
    input logic                  replace,
    input logic [           3:0] k,

    // both parities of the accumulation bank and of AVG, one cycle after the issue
    input logic [LANES-1:0][LANE_W-1:0] acc_rdata[2],
    input logic [LANES-1:0][LANE_W-1:0] avg_rdata[2],

    output logic                                     write_valid,
    output logic        [WORD_IDX_W-1:0]             write_word,
    output logic        [     LANES-1:0][LANE_W-1:0] write_data,
    output logic                                     done,
    output logic signed [   TRACE_W-1:0]             trace
);

  localparam int unsigned PASS_LAT = 5;  // read to write-back
  localparam int unsigned TREE_LAT = 5;  // write-back to trace
  localparam int unsigned DIFF_W = MAC_ACC_W + 2;

  logic [PASS_LAT+TREE_LAT-1:0] valid_pipe;
  logic [WORD_IDX_W-1:0] word_pipe[PASS_LAT];
  logic [LANES-1:0] diag_pipe[PASS_LAT];
  logic written_s1;
  logic written_s2;
  logic [LANES-1:0][LANE_W-1:0] acc_s2;
  logic [LANES-1:0][LANE_W-1:0] avg_s2;
  logic signed [DIFF_W-1:0] diff_s3[LANES][2];
  logic signed [MAC_ACC_W-1:0] base_s3[LANES][2];
  logic signed [MAC_ACC_W-1:0] step_s4[LANES][2];
  logic signed [MAC_ACC_W-1:0] base_s4[LANES][2];
  logic signed [TRACE_W-1:0] tree_s6[8];
  logic signed [TRACE_W-1:0] tree_s7[4];
  logic signed [TRACE_W-1:0] tree_s8[2];
  logic signed [TRACE_W-1:0] tree_s9;
  logic signed [MAC_ACC_W-1:0] avg_operand[LANES][2];
  logic signed [DIFF_W-1:0] diff_next[LANES][2];
  (* keep *) logic [3:0] shift_copy[LANES];  // k, or 0 when AVG is replaced
  logic round_s4[LANES][2];  // rounding bit d[k-1]
  logic [LANES-1:0][LANE_W-1:0] write_next;
  logic signed [TRACE_W-1:0] tree_s6_next[8];
  logic signed [TRACE_W-1:0] tree_s7_next[4];
  logic signed [TRACE_W-1:0] tree_s8_next[2];
  logic signed [TRACE_W-1:0] tree_s9_next;
  logic signed [TRACE_W-1:0] trace_next;

  assign write_valid = valid_pipe[PASS_LAT-1];
  assign write_word  = word_pipe[PASS_LAT-1];
  assign done        = valid_pipe[PASS_LAT+TREE_LAT-1] && !valid_pipe[PASS_LAT+TREE_LAT-2];

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      trace      <= '0;
    end else if (flush) begin
      valid_pipe <= '0;
      trace      <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PASS_LAT+TREE_LAT-2:0], issue};
      if (done) trace <= '0;
      else if (valid_pipe[PASS_LAT+TREE_LAT-2]) trace <= trace_next;
    end
  end

  // ---------------------------------------------------------------------------
  // AVERAGE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (issue) begin
      word_pipe[0] <= issue_word;
      diag_pipe[0] <= issue_diagonal;
      written_s1   <= issue_written;
    end
    for (int unsigned i = 1; i < PASS_LAT; i++) begin
      if (valid_pipe[i-1]) begin
        word_pipe[i] <= word_pipe[i-1];
        diag_pipe[i] <= diag_pipe[i-1];
      end
    end

    if (valid_pipe[0]) begin
      written_s2 <= written_s1;
      acc_s2     <= acc_rdata[word_pipe[0][0]];
      avg_s2     <= avg_rdata[word_pipe[0][0]];
    end

    // An invalid average is replaced, which is the formula with AVG = 0 and k = 0
    if (valid_pipe[1]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          diff_s3[lane][part] <= diff_next[lane][part];
          base_s3[lane][part] <= avg_operand[lane][part];
        end
      end
    end

    if (valid_pipe[2]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          step_s4[lane][part]  <= MAC_ACC_W'(diff_s3[lane][part] >>> shift_copy[lane]);
          round_s4[lane][part] <= (shift_copy[lane] != '0) && diff_s3[lane][part][{2'b00, shift_copy[lane]-4'd1}];
          base_s4[lane][part]  <= base_s3[lane][part];
        end
      end
    end

    if (valid_pipe[3]) write_data <= write_next;

    // ---------------------------------------------------------------------------
    // TRACE
    // ---------------------------------------------------------------------------
    if (valid_pipe[4]) tree_s6 <= tree_s6_next;
    if (valid_pipe[5]) tree_s7 <= tree_s7_next;
    if (valid_pipe[6]) tree_s8 <= tree_s8_next;
    if (valid_pipe[7]) tree_s9 <= tree_s9_next;
  end

  // ---------------------------------------------------------------------------
  // ADDERS
  // ---------------------------------------------------------------------------
  // The averaging and trace sums are 48 to 55 bits wide. Ripple adders of that width missed the slow-corner
  // period, so every one of them is a carry-select adder.

  // An invalid average is replaced, which is the formula with AVG = 0 and k = 0. Rounding is taken as
  // (d + 2^(k-1)) >>> k = (d >>> k) + d[k-1], and the bit goes in as the carry of the write-back sum, so no
  // rounding adder is needed. The shift is registered while the pass issues, one copy for each lane, so that
  // the fanout of its bits stays out of the shifters.
  always_ff @(posedge clk) begin
    if (issue) begin
      for (int unsigned lane = 0; lane < LANES; lane++) shift_copy[lane] <= replace ? '0 : k;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_step_add
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [MAC_ACC_W-1:0] acc;

      assign acc = written_s2 ? acc_s2[lane][part*MAC_ACC_W+:MAC_ACC_W] : '0;
      assign avg_operand[lane][part] = replace ? '0 : avg_s2[lane][part*MAC_ACC_W+:MAC_ACC_W];

      cm_add_select #(
          .WIDTH(DIFF_W)
      ) u_diff_add (
          .a       (DIFF_W'(acc)),
          .b       (~DIFF_W'(avg_operand[lane][part])),
          .carry_in(1'b1),
          .sum     (diff_next[lane][part])
      );
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_write_add
    for (genvar part = 0; part < 2; part++) begin : g_part
      // The result lies between AVG and ACC, so the 48-bit sum cannot wrap
      cm_add_select #(
          .WIDTH(MAC_ACC_W)
      ) u_add (
          .a       (base_s4[lane][part]),
          .b       (step_s4[lane][part]),
          .carry_in(round_s4[lane][part]),
          .sum     (write_next[lane][part*MAC_ACC_W+:MAC_ACC_W])
      );
    end
  end

  for (genvar i = 0; i < 8; i++) begin : g_tree_s6
    logic signed [MAC_ACC_W-1:0] left;
    logic signed [MAC_ACC_W-1:0] right;

    assign left  = diag_pipe[4][2*i] ? write_data[2*i][MAC_ACC_W-1:0] : '0;
    assign right = diag_pipe[4][2*i+1] ? write_data[2*i+1][MAC_ACC_W-1:0] : '0;

    cm_add_select #(
        .WIDTH(TRACE_W)
    ) u_add (
        .a       (TRACE_W'(left)),
        .b       (TRACE_W'(right)),
        .carry_in(1'b0),
        .sum     (tree_s6_next[i])
    );
  end

  for (genvar i = 0; i < 4; i++) begin : g_tree_s7
    cm_add_select #(
        .WIDTH(TRACE_W)
    ) u_add (
        .a       (tree_s6[2*i]),
        .b       (tree_s6[2*i+1]),
        .carry_in(1'b0),
        .sum     (tree_s7_next[i])
    );
  end

  for (genvar i = 0; i < 2; i++) begin : g_tree_s8
    cm_add_select #(
        .WIDTH(TRACE_W)
    ) u_add (
        .a       (tree_s7[2*i]),
        .b       (tree_s7[2*i+1]),
        .carry_in(1'b0),
        .sum     (tree_s8_next[i])
    );
  end

  cm_add_select #(
      .WIDTH(TRACE_W)
  ) u_tree_s9_add (
      .a       (tree_s8[0]),
      .b       (tree_s8[1]),
      .carry_in(1'b0),
      .sum     (tree_s9_next)
  );

  cm_add_select #(
      .WIDTH(TRACE_W)
  ) u_trace_add (
      .a       (trace),
      .b       (tree_s9),
      .carry_in(1'b0),
      .sum     (trace_next)
  );

endmodule
