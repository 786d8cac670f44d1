// Eight multiply-accumulators of the tracking transform with their own copy of the shell's control stages.
module cm_track_group
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned GROUP = 0,
    localparam int unsigned LANES = JAC_LOAD_LANES,
    localparam int unsigned PASS_ROWS = N_ANT / LANES,
    localparam int unsigned ROW_ADDR_W = $clog2(N_ANT),
    localparam int unsigned CHUNK_W = 3,
    localparam int unsigned GROUP_W = 3,
    localparam int unsigned B_W = TRK_T_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ctl_all_soft_reset,
    // SHELL STAGE 1
    input  logic                                    valid_s1,
    input  logic                                    first_s1,
    input  logic                                    upper_s1,
    input  logic                                    phase2_s1,
    input  logic                                    last_s1,
    input  logic        [CHUNK_W-1:0]               chunk_s1,
    input  logic        [GROUP_W-1:0]               t_group_s1,
    input  cm_jac_cpx_t                             rn_entry_s1,
    // OPERAND ROWS
    input  cm_jac_cpx_t [  N_ANT-1:0]               v_row_s2,
    input  logic        [  N_ANT-1:0][1:0][B_W-1:0] t_row_s2,            // re, im
    // RESULTS
    output logic        [  LANES-1:0][1:0][B_W-1:0] result_s8            // re, im
);

  typedef struct packed {
    logic phase2;
    logic last;
  } mac_tag_t;

  // ---------------------------------------------------------------------------
  // CONTROL COPIES
  // ---------------------------------------------------------------------------
  // These registers equal the shell's stages of the same name in every cycle.
  // They are kept apart in synthesis, so that each group drives only its own
  // accumulators.
  (* keep *)logic                      valid_s2;
  (* keep *)logic                      valid_s3;
  (* keep *)logic                      valid_s4;
  (* keep *)logic                      valid_s5;
  (* keep *)logic                      end_s6;
  (* keep *)logic                      end_s7;
  (* keep *)logic                      first_s2;
  (* keep *)logic                      first_s3;
  (* keep *)logic                      first_s4;
  (* keep *)logic                      upper_s2;
  (* keep *)mac_tag_t                  tag_s2;
  (* keep *)mac_tag_t                  tag_s3;
  (* keep *)mac_tag_t                  tag_s4;
  (* keep *)mac_tag_t                  tag_s5;
  (* keep *)logic                      phase2_s6;
  (* keep *)logic                      phase2_s7;
  (* keep *)logic        [CHUNK_W-1:0] chunk_s2;
  (* keep *)logic        [GROUP_W-1:0] t_group_s2;
  (* keep *)cm_jac_cpx_t               rn_entry_s2;
  logic                      low_en_s5;

  assign low_en_s5 = valid_s5 && tag_s5.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      end_s6   <= 1'b0;
      end_s7   <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      end_s6   <= 1'b0;
      end_s7   <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      end_s6   <= low_en_s5;
      end_s7   <= end_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      first_s2      <= first_s1;
      upper_s2      <= upper_s1;
      tag_s2.phase2 <= phase2_s1;
      tag_s2.last   <= last_s1;
      chunk_s2      <= chunk_s1;
      t_group_s2    <= t_group_s1;
      rn_entry_s2   <= rn_entry_s1;
    end
    if (valid_s2) begin
      first_s3 <= first_s2;
      tag_s3   <= tag_s2;
    end
    if (valid_s3) begin
      first_s4 <= first_s3;
      tag_s4   <= tag_s3;
    end
    if (valid_s4) tag_s5 <= tag_s4;
    if (low_en_s5) phase2_s6 <= tag_s5.phase2;
    if (end_s6) phase2_s7 <= phase2_s6;
  end

  // ---------------------------------------------------------------------------
  // OPERAND SIGNS
  // ---------------------------------------------------------------------------
  // Lower-triangle reads conjugate B, phase 2 conjugates A
  logic                  conj_b_s2;
  logic                  neg_ii_s2;
  logic                  neg_ri_s2;
  logic                  neg_ir_s2;
  logic signed [B_W-1:0] rn_re_s2;
  logic signed [B_W-1:0] rn_im_s2;

  assign conj_b_s2 = !tag_s2.phase2 && !upper_s2;
  assign neg_ii_s2 = !(tag_s2.phase2 ^ conj_b_s2);
  assign neg_ri_s2 = conj_b_s2;
  assign neg_ir_s2 = tag_s2.phase2;
  assign rn_re_s2  = B_W'(rn_entry_s2.re) <<< 3;
  assign rn_im_s2  = B_W'(rn_entry_s2.im) <<< 3;

  // ---------------------------------------------------------------------------
  // MULTIPLY-ACCUMULATORS
  // ---------------------------------------------------------------------------
  // Accumulator j = 8m + l adds column j of T in phase 1. In phase 2 it adds
  // A0[PASS_ROWS * chunk + m][8 * group + l].
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mac
    localparam int unsigned J = GROUP * LANES + lane;

    cm_jac_cpx_t           a_s2;
    logic signed [B_W-1:0] b_re_s2;
    logic signed [B_W-1:0] b_im_s2;

    always_comb begin
      if (tag_s2.phase2) begin
        a_s2    = v_row_s2[ROW_ADDR_W'(chunk_s2)*ROW_ADDR_W'(PASS_ROWS)+ROW_ADDR_W'(GROUP)];
        b_re_s2 = t_row_s2[ROW_ADDR_W'({t_group_s2, 3'(lane)})][1];
        b_im_s2 = t_row_s2[ROW_ADDR_W'({t_group_s2, 3'(lane)})][0];
      end else begin
        a_s2    = v_row_s2[J];
        b_re_s2 = rn_re_s2;
        b_im_s2 = rn_im_s2;
      end
    end

    cm_track_mac u_mac (
        .clk               (clk),
        .operand_en_s2     (valid_s2),
        .a_s2              (a_s2),
        .b_re_s2           (b_re_s2),
        .b_im_s2           (b_im_s2),
        .neg_ii_s2         (neg_ii_s2),
        .neg_ri_s2         (neg_ri_s2),
        .neg_ir_s2         (neg_ir_s2),
        .mul_en_s3         (valid_s3),
        .acc_en_s4         (valid_s4),
        .acc_first_s4      (first_s4),
        .acc_phase2_s4     (tag_s4.phase2),
        .low_en_s5         (low_en_s5),
        .high_en_s6        (end_s6),
        .saturate_en_s7    (end_s7),
        .saturate_phase2_s7(phase2_s7),
        .result_re_s8      (result_s8[lane][1]),
        .result_im_s8      (result_s8[lane][0])
    );
  end

endmodule
