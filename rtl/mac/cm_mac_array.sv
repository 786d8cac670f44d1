// MAC array: scheduler, combine, covariance and precode datapath, drain.
module cm_mac_array
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned N_BEAM = 16,
    parameter bit TRX_EN = 1'b0,
    localparam int unsigned N_COL = N_ANT / 2,
    localparam int unsigned PROD_W = 2 * IQ_W,
    localparam int unsigned COV_LANES = 16
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      ctl_all_enable,
    input  logic                                                      ctl_all_soft_reset,
    input  cm_epoch_t                                                 tim_all_ul_epoch_cur,
    input  cm_epoch_t                                                 tim_all_ul_epoch_next,
    // VECTORS FROM INGRESS
    input  logic                                                      ing_mac_vec_valid,
    output logic                                                      mac_ing_vec_ready,
    input  cm_vec_desc_t                                              ing_mac_vec_desc,
    input  logic         [     N_ANT-1:0][      CPX_W-1:0]            ing_mac_vec_data,
    // VECTORS FROM DL INGRESS
    input  logic                                                      dl_mac_vec_valid,
    output logic                                                      mac_dl_vec_ready,
    input  cm_vec_desc_t                                              dl_mac_vec_desc,
    input  logic         [    N_BEAM-1:0][      CPX_W-1:0]            dl_mac_vec_data,
    // WEIGHT STORE
    output logic                                                      mac_ws_rd_valid,
    output logic         [ SUBBAND_W-1:0]                             mac_ws_rd_subband,
    output logic         [ABS_SLOT_W-1:0]                             mac_ws_rd_abs_slot,
    output logic                                                      mac_ws_rd_half,
    output cm_dir_e                                                   mac_ws_rd_dir,
    input  logic         [    N_BEAM-1:0][      N_COL-1:0][CPX_W-1:0] ws_mac_weight,
    input  logic         [     N_COL-1:0][      CPX_W-1:0]            ws_mac_cal,
    output logic                                                      mac_ws_ul_idle,
    output logic                                                      mac_ws_dl_idle,
    // BEAMS TO EGRESS
    output logic                                                      mac_egr_beam_valid,
    output cm_vec_desc_t                                              mac_egr_beam_desc,
    output logic         [    N_BEAM-1:0][      CPX_W-1:0]            mac_egr_beam_data,
    // ANTENNAS TO DL EGRESS
    output logic                                                      mac_egr_dl_valid,
    output cm_vec_desc_t                                              mac_egr_dl_desc,
    output logic         [     N_ANT-1:0][      CPX_W-1:0]            mac_egr_dl_data,
    // COVARIANCE DRAIN
    output logic                                                      mac_cov_drain_valid,
    input  logic                                                      cov_mac_drain_ready,
    output logic         [ SUBBAND_W-1:0]                             mac_cov_drain_subband,
    output logic         [ABS_SLOT_W-1:0]                             mac_cov_drain_abs_slot,
    output logic         [          11:0]                             mac_cov_drain_entry_base,
    output logic                                                      mac_cov_drain_last,
    output logic         [ COV_LANES-1:0][2*MAC_ACC_W-1:0]            mac_cov_drain_entry,
    output logic                                                      mac_cov_run_end,
    // CONTROL
    output cm_alarm_t                                                 mac_ctl_alarm,
    output logic                                                      mac_ctl_quiet
);

  localparam int unsigned DESC_PIPE_N = 8;  // s0 to the beam output
  localparam int unsigned ROUND_STAGE = 4;  // first half leaves the row tree
  localparam int unsigned OUT_STAGE = 6;

  // SCHEDULER
  logic                  accept;
  logic                  accept_dl;
  logic                  issue_valid_s0;
  logic                  issue_cov_s0;
  logic                  issue_dl_s0;
  logic [           1:0] issue_step_s0;
  logic                  issue_first_s0;
  logic                  swap;
  logic [ SUBBAND_W-1:0] swap_subband;
  logic [ABS_SLOT_W-1:0] swap_abs_slot;
  logic                  drain_busy;
  logic                  drain_done;
  logic                  drop_pulse;
  logic                  dl_drop_pulse;
  logic                  sched_busy;

  cm_mac_sched #(
      .TRX_EN(TRX_EN)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_enable    (ctl_all_enable),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .ing_mac_vec_valid (ing_mac_vec_valid),
      .mac_ing_vec_ready (mac_ing_vec_ready),
      .head_sym_type     (ing_mac_vec_desc.sym_type),
      .head_subband      (ing_mac_vec_desc.tag.subband),
      .head_symbol       (ing_mac_vec_desc.tag.symbol),
      .head_abs_slot     (ing_mac_vec_desc.abs_slot),
      .head_last         (ing_mac_vec_desc.last),
      .dl_mac_vec_valid  (dl_mac_vec_valid),
      .mac_dl_vec_ready  (mac_dl_vec_ready),
      .dl_head_sym_type  (dl_mac_vec_desc.sym_type),
      .accept            (accept),
      .accept_dl         (accept_dl),
      .issue_dl_s0       (issue_dl_s0),
      .issue_valid_s0    (issue_valid_s0),
      .issue_cov_s0      (issue_cov_s0),
      .issue_step_s0     (issue_step_s0),
      .issue_first_s0    (issue_first_s0),
      .swap              (swap),
      .swap_subband      (swap_subband),
      .swap_abs_slot     (swap_abs_slot),
      .drain_busy        (drain_busy),
      .drain_done        (drain_done),
      .drop_pulse        (drop_pulse),
      .dl_drop_pulse     (dl_drop_pulse),
      .sched_busy        (sched_busy)
  );

  // ACCEPT REGISTERS
  // A DL vector fills the first N_BEAM entries, one layer each.
  logic         [N_ANT-1:0][CPX_W-1:0] vec_s0;
  cm_vec_desc_t                        desc_s0;

  always_ff @(posedge clk) begin
    if (accept) begin
      vec_s0  <= ing_mac_vec_data;
      desc_s0 <= ing_mac_vec_desc;
    end else if (accept_dl) begin
      vec_s0[N_BEAM-1:0] <= dl_mac_vec_data;
      desc_s0            <= dl_mac_vec_desc;
    end
  end

  // WEIGHT READ
  // The store answers two cycles after the request, so the first half is requested in the cycle the
  // vector is taken and the second half one cycle later.
  logic read_first;
  logic read_second;

  assign read_first  = (accept && ing_mac_vec_desc.sym_type == SYM_UL_DATA)
      || (accept_dl && dl_mac_vec_desc.sym_type == SYM_DL);
  assign read_second = issue_valid_s0 && !issue_cov_s0 && issue_step_s0 == '0;

  always_comb begin
    mac_ws_rd_valid    = read_first || read_second;
    mac_ws_rd_half     = !read_first;
    mac_ws_rd_subband  = desc_s0.tag.subband;
    mac_ws_rd_abs_slot = desc_s0.abs_slot;
    mac_ws_rd_dir      = issue_dl_s0 ? DIR_DL : DIR_UL;
    if (accept) begin
      mac_ws_rd_subband  = ing_mac_vec_desc.tag.subband;
      mac_ws_rd_abs_slot = ing_mac_vec_desc.abs_slot;
      mac_ws_rd_dir      = DIR_UL;
    end else if (accept_dl) begin
      mac_ws_rd_subband  = dl_mac_vec_desc.tag.subband;
      mac_ws_rd_abs_slot = dl_mac_vec_desc.abs_slot;
      mac_ws_rd_dir      = DIR_DL;
    end
  end

  assign mac_ws_ul_idle = !ing_mac_vec_valid && !(issue_valid_s0 && !issue_dl_s0);
  assign mac_ws_dl_idle = !dl_mac_vec_valid && !(issue_valid_s0 && issue_dl_s0);

  // EPOCH OF THE VECTOR
  logic [ABS_SLOT_W-1:0] next_distance;
  logic                  use_next;
  logic [           2:0] out_shift_s0;
  logic [           2:0] dl_shift_s0;
  logic [           4:0] n_beam_s0;

  assign next_distance = desc_s0.abs_slot - tim_all_ul_epoch_next.first_slot;
  assign use_next = !next_distance[ABS_SLOT_W-1];
  assign out_shift_s0  = use_next ? tim_all_ul_epoch_next.cfg.out_shift : tim_all_ul_epoch_cur.cfg.out_shift;
  assign dl_shift_s0 = use_next ? tim_all_ul_epoch_next.cfg.dl_shift : tim_all_ul_epoch_cur.cfg.dl_shift;
  assign n_beam_s0 = use_next ? tim_all_ul_epoch_next.cfg.n_beam : tim_all_ul_epoch_cur.cfg.n_beam;

  // OPERANDS AND STEP CONTROL
  // Layers at or past the epoch's beam count are cleared, so they add nothing to a precode sum.
  logic [N_ANT-1:0][CPX_W-1:0] vec_s1;
  logic                        mul_valid_s1;
  logic                        mul_cov_s1;
  logic                        mul_dl_s1;
  logic [      1:0]            mul_step_s1;
  logic                        mul_first_s1;
  logic                        prod_valid_s2;
  logic                        prod_cov_s2;
  logic                        prod_dl_s2;
  logic [      1:0]            prod_step_s2;
  logic                        prod_first_s2;

  always_ff @(posedge clk) begin
    if (issue_valid_s0 && issue_step_s0 == '0) begin
      vec_s1 <= vec_s0;
      if (issue_dl_s0) begin
        for (int layer = 0; layer < N_BEAM; layer++) begin
          if (5'(layer) >= n_beam_s0) vec_s1[layer] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1  <= 1'b0;
      mul_cov_s1    <= 1'b0;
      mul_dl_s1     <= 1'b0;
      mul_step_s1   <= '0;
      mul_first_s1  <= 1'b0;
      prod_valid_s2 <= 1'b0;
      prod_cov_s2   <= 1'b0;
      prod_dl_s2    <= 1'b0;
      prod_step_s2  <= '0;
      prod_first_s2 <= 1'b0;
    end else begin
      mul_valid_s1  <= issue_valid_s0;
      mul_cov_s1    <= issue_cov_s0;
      mul_dl_s1     <= issue_valid_s0 && issue_dl_s0;
      mul_step_s1   <= issue_step_s0;
      mul_first_s1  <= issue_first_s0;
      prod_valid_s2 <= mul_valid_s1;
      prod_cov_s2   <= mul_cov_s1;
      prod_dl_s2    <= mul_dl_s1;
      prod_step_s2  <= mul_step_s1;
      prod_first_s2 <= mul_first_s1;
    end
  end

  // COMBINE TREE CONTROL
  logic tree_valid_s3;
  logic tree_valid_s4;
  logic tree_valid_s5;
  logic tree_half_s3;
  logic tree_half_s4;
  logic tree_half_s5;
  logic sum_valid_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_s3 <= 1'b0;
      tree_valid_s4 <= 1'b0;
      tree_valid_s5 <= 1'b0;
      tree_half_s3  <= 1'b0;
      tree_half_s4  <= 1'b0;
      tree_half_s5  <= 1'b0;
      sum_valid_s6  <= 1'b0;
    end else begin
      tree_valid_s3 <= prod_valid_s2 && !prod_cov_s2 && !prod_dl_s2;
      tree_valid_s4 <= tree_valid_s3;
      tree_valid_s5 <= tree_valid_s4;
      tree_half_s3  <= prod_step_s2[0];
      tree_half_s4  <= tree_half_s3;
      tree_half_s5  <= tree_half_s4;
      sum_valid_s6  <= tree_valid_s5 && tree_half_s5;
    end
  end

  // DESCRIPTOR PIPE
  // Entry k holds the vector k+2 cycles after it was taken, so the last entry meets the beams.
  logic         [DESC_PIPE_N-1:0] desc_valid;
  cm_vec_desc_t                   desc_pipe     [DESC_PIPE_N];
  logic         [            2:0] out_shift_pipe[DESC_PIPE_N];
  logic         [            4:0] n_beam_pipe   [DESC_PIPE_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= '0;
    end else begin
      desc_valid <= {
        desc_valid[DESC_PIPE_N-2:0], issue_valid_s0 && !issue_cov_s0 && issue_step_s0 == '0
      };
      if (issue_dl_s0) desc_valid[0] <= 1'b0;  // precode has no beam beat
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s0 && !issue_cov_s0 && !issue_dl_s0 && issue_step_s0 == '0) begin
      desc_pipe[0]      <= desc_s0;
      out_shift_pipe[0] <= out_shift_s0;
      n_beam_pipe[0]    <= n_beam_s0;
    end
    for (int stage = 1; stage < DESC_PIPE_N; stage++) begin
      if (desc_valid[stage-1]) begin
        desc_pipe[stage]      <= desc_pipe[stage-1];
        out_shift_pipe[stage] <= out_shift_pipe[stage-1];
        n_beam_pipe[stage]    <= n_beam_pipe[stage-1];
      end
    end
  end

  // CELL ARRAY AND ROW TREES
  logic [N_BEAM-1:0][N_COL-1:0][3:0][PROD_W-1:0]    prod_s2;
  logic [N_BEAM-1:0][N_COL-1:0][3:0][PROD_W-1:0]    prod_s3;
  logic [3:0][N_BEAM-1:0][N_COL-1:0][MAC_ACC_W-1:0] acc_re;
  logic [3:0][N_BEAM-1:0][N_COL-1:0][MAC_ACC_W-1:0] acc_im;

  for (genvar row = 0; row < N_BEAM; row++) begin : g_row
    for (genvar col = 0; col < N_COL; col++) begin : g_col
      logic [3:0][MAC_ACC_W-1:0] cell_re;
      logic [3:0][MAC_ACC_W-1:0] cell_im;

      cm_mac_cell #(
          .N_ANT(N_ANT),
          .ROW  (row),
          .COL  (col)
      ) u_cell (
          .clk         (clk),
          .mul_valid_s1(mul_valid_s1),
          .mul_cov_s1  (mul_cov_s1),
          .mul_step_s1 (mul_step_s1),
          .mul_dl_s1   (mul_dl_s1),
          .vec_s1      (vec_s1),
          .weight_s1   (ws_mac_weight[row][col]),
          .acc_valid_s2(prod_valid_s2 && prod_cov_s2),
          .acc_first_s2(prod_first_s2),
          .acc_step_s2 (prod_step_s2),
          .prod_s2     (prod_s2[row][col]),
          .acc_re      (cell_re),
          .acc_im      (cell_im)
      );

      for (genvar step = 0; step < 4; step++) begin : g_step
        assign acc_re[step][row][col] = cell_re[step];
        assign acc_im[step][row][col] = cell_im[step];
      end
    end

    cm_mac_row #(
        .N_COL(N_COL)
    ) u_row (
        .clk         (clk),
        .prod_s2     (prod_s2[row]),
        .prod_en_s2  (prod_valid_s2 && !prod_cov_s2),
        .tree_en_s3  (tree_valid_s3),
        .tree_en_s4  (tree_valid_s4),
        .hold_en_s5  (tree_valid_s5 && !tree_half_s5),
        .sum_en_s5   (tree_valid_s5 && tree_half_s5),
        .out_shift_s5(out_shift_pipe[ROUND_STAGE]),
        .out_en_s6   (sum_valid_s6),
        .out_shift_s6(out_shift_pipe[OUT_STAGE]),
        .beam_on_s6  (5'(row) < n_beam_pipe[OUT_STAGE]),
        .prod_s3     (prod_s3[row]),
        .beam_s7     (mac_egr_beam_data[row])
    );
  end

  assign mac_egr_beam_valid = desc_valid[DESC_PIPE_N-1];
  assign mac_egr_beam_desc  = desc_pipe[DESC_PIPE_N-1];

  // PRECODE
  logic dl_busy;

  if (TRX_EN) begin : g_precode
    localparam int unsigned DL_PIPE_N = 9;  // s0 to the antenna output
    localparam int unsigned DL_ROUND_STAGE = 3;
    localparam int unsigned DL_SAT_STAGE = 4;

    // Stage flags of the precode pipe, one bit a stage from the products on, and its half.
    logic [8:2] dl_valid;
    logic [8:2] dl_half;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dl_valid <= '0;
        dl_half  <= '0;
      end else begin
        dl_valid <= {dl_valid[7:2], mul_valid_s1 && mul_dl_s1};
        dl_half  <= {dl_half[7:2], mul_step_s1[0]};
      end
    end

    // Descriptor and shift of each DL vector, entry k k+2 cycles after the take.
    logic         [DL_PIPE_N-1:0] dl_desc_valid;
    cm_vec_desc_t                 dl_desc_pipe  [DL_PIPE_N];
    logic         [          2:0] dl_shift_pipe [DL_PIPE_N];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dl_desc_valid <= '0;
      end else begin
        dl_desc_valid <= {
          dl_desc_valid[DL_PIPE_N-2:0], issue_valid_s0 && issue_dl_s0 && issue_step_s0 == '0
        };
      end
    end

    always_ff @(posedge clk) begin
      if (issue_valid_s0 && issue_dl_s0 && issue_step_s0 == '0) begin
        dl_desc_pipe[0]  <= desc_s0;
        dl_shift_pipe[0] <= dl_shift_s0;
      end
      for (int stage = 1; stage < DL_PIPE_N; stage++) begin
        if (dl_desc_valid[stage-1]) begin
          dl_desc_pipe[stage]  <= dl_desc_pipe[stage-1];
          dl_shift_pipe[stage] <= dl_shift_pipe[stage-1];
        end
      end
    end

    // Column trees
    for (genvar col = 0; col < N_COL; col++) begin : g_col
      logic [N_BEAM-1:0][3:0][PROD_W-1:0] col_prod_s3;

      for (genvar row = 0; row < N_BEAM; row++) begin : g_row
        assign col_prod_s3[row] = prod_s3[row][col];
      end

      cm_mac_col #(
          .N_BEAM(N_BEAM)
      ) u_col (
          .clk            (clk),
          .prod_s3        (col_prod_s3),
          .tree_en_s3     (dl_valid[3]),
          .tree_en_s4     (dl_valid[4]),
          .dl_shift_s4    (dl_shift_pipe[DL_ROUND_STAGE]),
          .sat_en_s5      (dl_valid[5]),
          .dl_shift_s5    (dl_shift_pipe[DL_SAT_STAGE]),
          .cal_s1         (ws_mac_cal[col]),
          .cal_en_s1      (mul_valid_s1 && mul_dl_s1),
          .cal_en_s2      (dl_valid[2]),
          .cal_en_s3      (dl_valid[3]),
          .cal_en_s4      (dl_valid[4]),
          .cal_en_s5      (dl_valid[5]),
          .mul_en_s6      (dl_valid[6]),
          .out_en_s7      (dl_valid[7]),
          .hold_en_s8     (dl_valid[8] && !dl_half[8]),
          .antenna_s8     (mac_egr_dl_data[N_COL+col]),
          .antenna_hold_s9(mac_egr_dl_data[col])
      );
    end

    assign mac_egr_dl_valid = dl_desc_valid[DL_PIPE_N-1];
    assign mac_egr_dl_desc  = dl_desc_pipe[DL_PIPE_N-1];
    assign dl_busy          = (dl_valid != '0) || (dl_desc_valid != '0);
  end else begin : g_no_precode
    logic unused_dl;

    assign unused_dl        = ^{ws_mac_cal, dl_shift_s0, prod_s3};
    assign mac_egr_dl_valid = 1'b0;
    assign mac_egr_dl_desc  = '0;
    assign mac_egr_dl_data  = '0;
    assign dl_busy          = 1'b0;
  end

  // COVARIANCE DRAIN
  cm_mac_drain #(
      .N_ANT(N_ANT)
  ) u_drain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_all_soft_reset      (ctl_all_soft_reset),
      .swap                    (swap),
      .swap_subband            (swap_subband),
      .swap_abs_slot           (swap_abs_slot),
      .acc_re                  (acc_re),
      .acc_im                  (acc_im),
      .drain_busy              (drain_busy),
      .drain_done              (drain_done),
      .mac_cov_drain_valid     (mac_cov_drain_valid),
      .cov_mac_drain_ready     (cov_mac_drain_ready),
      .mac_cov_drain_subband   (mac_cov_drain_subband),
      .mac_cov_drain_abs_slot  (mac_cov_drain_abs_slot),
      .mac_cov_drain_entry_base(mac_cov_drain_entry_base),
      .mac_cov_drain_last      (mac_cov_drain_last),
      .mac_cov_drain_entry     (mac_cov_drain_entry)
  );

  assign mac_cov_run_end = swap;

  // ALARMS AND QUIET
  logic pipe_busy;

  assign pipe_busy = mul_valid_s1 || prod_valid_s2 || tree_valid_s3 || tree_valid_s4
      || tree_valid_s5 || sum_valid_s6 || (desc_valid != '0) || dl_busy;

  always_comb begin
    mac_ctl_alarm               = '0;
    mac_ctl_alarm.sched_drop    = drop_pulse;
    mac_ctl_alarm.dl_sched_drop = dl_drop_pulse;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_ctl_quiet <= 1'b0;
    end else begin
      mac_ctl_quiet <= ctl_all_soft_reset && !sched_busy && !pipe_busy && !drain_busy;
    end
  end

endmodule
