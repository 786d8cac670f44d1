// Proof harness for the MAC array scheduler: every vector taken is issued once, in order, UL and DL.
module cm_mac_sched_formal
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 16,
    parameter int unsigned N_BEAM = 4,
    parameter bit PROGRESS = 1'b0  // hold the drain ready and check the wait bound
) (
    input logic         clk,
    input logic         ctl_all_enable,
    input logic         ctl_all_soft_reset,
    input logic         ing_mac_vec_valid,
    input cm_vec_desc_t ing_mac_vec_desc,
    input logic         dl_mac_vec_valid,
    input cm_vec_desc_t dl_mac_vec_desc,
    input logic         cov_mac_drain_ready
);

  localparam int unsigned L_MAC = 9;
  localparam int unsigned L_MAC_DL = 10;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned DRAIN_BEATS = (ENTRIES + 15) / 16;
  localparam int unsigned COPY_AFTER_LAST = 7;
  localparam int unsigned COPY_AFTER_CLOSE = 3;
  // Wait bound with the drain always ready, summed from the rest of a covariance operation and two
  // drains with their copy delays. A vector that closes the open run and ends its own run waits
  // for the drain of an earlier run and then for the drain of the run it closes.
  localparam int unsigned WAIT_BOUND = 3 + (COPY_AFTER_LAST + DRAIN_BEATS + 1) + 1 +
      (COPY_AFTER_CLOSE + 1 + DRAIN_BEATS + 1) + 1;
  localparam int unsigned WAIT_W = 6;

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  // Vector data, weights, calibration and epochs only reach the beam and antenna values, so they are
  // tied off. The TRX build is proved, because it holds every operation of the UL builds.
  logic         ready;
  logic         dl_ready;
  logic         beam_valid;
  cm_vec_desc_t beam_desc;
  logic         dl_valid;
  cm_vec_desc_t dl_desc;
  cm_alarm_t    alarm;

  cm_mac_array #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(1'b1)
  ) u_array (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_all_enable          (ctl_all_enable),
      .ctl_all_soft_reset      (ctl_all_soft_reset),
      .tim_all_ul_epoch_cur    ('0),
      .tim_all_ul_epoch_next   ('0),
      .ing_mac_vec_valid       (ing_mac_vec_valid),
      .mac_ing_vec_ready       (ready),
      .ing_mac_vec_desc        (ing_mac_vec_desc),
      .ing_mac_vec_data        ('0),
      .dl_mac_vec_valid        (dl_mac_vec_valid),
      .mac_dl_vec_ready        (dl_ready),
      .dl_mac_vec_desc         (dl_mac_vec_desc),
      .dl_mac_vec_data         ('0),
      .mac_ws_rd_valid         (),
      .mac_ws_rd_subband       (),
      .mac_ws_rd_abs_slot      (),
      .mac_ws_rd_half          (),
      .mac_ws_rd_dir           (),
      .ws_mac_weight           ('0),
      .ws_mac_cal              ('0),
      .mac_ws_ul_idle          (),
      .mac_ws_dl_idle          (),
      .mac_egr_beam_valid      (beam_valid),
      .mac_egr_beam_desc       (beam_desc),
      .mac_egr_beam_data       (),
      .mac_egr_dl_valid        (dl_valid),
      .mac_egr_dl_desc         (dl_desc),
      .mac_egr_dl_data         (),
      .mac_cov_drain_valid     (),
      .cov_mac_drain_ready     (cov_mac_drain_ready),
      .mac_cov_drain_subband   (),
      .mac_cov_drain_abs_slot  (),
      .mac_cov_drain_entry_base(),
      .mac_cov_drain_last      (),
      .mac_cov_drain_entry     (),
      .mac_cov_run_end         (),
      .mac_ctl_alarm           (alarm),
      .mac_ctl_quiet           ()
  );

  // LEGAL INGRESS HEAD
  // An offered vector stays offered and unchanged until it is taken, unless a soft reset drops it.
  logic         valid_d1;
  logic         ready_d1;
  logic         soft_reset_d1;
  cm_vec_desc_t desc_d1;
  logic         dl_valid_d1;
  logic         dl_ready_d1;
  cm_vec_desc_t dl_desc_d1;

  always_ff @(posedge clk) begin
    valid_d1      <= ing_mac_vec_valid;
    ready_d1      <= ready;
    soft_reset_d1 <= ctl_all_soft_reset;
    desc_d1       <= ing_mac_vec_desc;
    dl_valid_d1   <= dl_mac_vec_valid;
    dl_ready_d1   <= dl_ready;
    dl_desc_d1    <= dl_mac_vec_desc;
  end

  always_comb begin
    if (init) assume (!ing_mac_vec_valid);
    if (init) assume (!dl_mac_vec_valid);
    if (!init && valid_d1 && !ready_d1 && !soft_reset_d1 && !ctl_all_soft_reset) begin
      assume (ing_mac_vec_valid);
      assume (ing_mac_vec_desc == desc_d1);
    end
    if (!init && dl_valid_d1 && !dl_ready_d1 && !soft_reset_d1 && !ctl_all_soft_reset) begin
      assume (dl_mac_vec_valid);
      assume (dl_mac_vec_desc == dl_desc_d1);
    end
    if (PROGRESS) begin
      assume (cov_mac_drain_ready);
      assume (ctl_all_enable);
      assume (!ctl_all_soft_reset);
    end
  end

  // REFERENCE PIPES
  // Entry k of each pipe is what was taken k+1 cycles ago.
  logic                     accept;
  logic                     take_data;
  logic                     take_sound;
  logic                     take_other;
  logic         [L_MAC-1:0] data_pipe = '0;
  cm_vec_desc_t             desc_pipe        [L_MAC];
  logic         [      3:0] sound_pipe = '0;
  logic                     drop_owed = 1'b0;

  assign accept     = ing_mac_vec_valid && ready;
  assign take_data  = accept && (ing_mac_vec_desc.sym_type == SYM_UL_DATA);
  assign take_sound = accept && (ing_mac_vec_desc.sym_type == SYM_UL_SOUND);
  assign take_other = accept && !take_data && !take_sound;

  logic                        accept_dl;
  logic                        take_precode;
  logic                        take_dl_other;
  logic         [L_MAC_DL-1:0] precode_pipe = '0;
  cm_vec_desc_t                dl_desc_pipe        [L_MAC_DL];
  logic                        dl_drop_owed = 1'b0;

  assign accept_dl     = dl_mac_vec_valid && dl_ready;
  assign take_precode  = accept_dl && (dl_mac_vec_desc.sym_type == SYM_DL);
  assign take_dl_other = accept_dl && !take_precode;

  always_ff @(posedge clk) begin
    data_pipe       <= {data_pipe[L_MAC-2:0], take_data && !init};
    sound_pipe      <= {sound_pipe[2:0], take_sound && !init};
    drop_owed       <= take_other && !init;
    desc_pipe[0]    <= ing_mac_vec_desc;
    precode_pipe    <= {precode_pipe[L_MAC_DL-2:0], take_precode && !init};
    dl_drop_owed    <= take_dl_other && !init;
    dl_desc_pipe[0] <= dl_mac_vec_desc;
    for (int stage = 1; stage < L_MAC; stage++) begin
      desc_pipe[stage] <= desc_pipe[stage-1];
    end
    for (int stage = 1; stage < L_MAC_DL; stage++) begin
      dl_desc_pipe[stage] <= dl_desc_pipe[stage-1];
    end
  end

  // ISSUE STAGE OF THE SCHEDULER
  logic       issue_valid;
  logic       issue_cov;
  logic       issue_dl;
  logic [1:0] issue_step;
  logic       expect_issue;
  logic       expect_cov;
  logic       expect_dl;
  logic [1:0] expect_step;

  assign issue_valid = u_array.issue_valid_s0;
  assign issue_cov   = u_array.issue_cov_s0;
  assign issue_dl    = u_array.issue_dl_s0;
  assign issue_step  = u_array.issue_step_s0;

  always_comb begin
    expect_issue = 1'b1;
    expect_cov   = 1'b0;
    expect_dl    = 1'b0;
    expect_step  = '0;
    if (data_pipe[0] || sound_pipe[0] || precode_pipe[0]) begin
      expect_cov  = sound_pipe[0];
      expect_dl   = precode_pipe[0];
      expect_step = 2'd0;
    end else if (data_pipe[1] || sound_pipe[1] || precode_pipe[1]) begin
      expect_cov  = sound_pipe[1];
      expect_dl   = precode_pipe[1];
      expect_step = 2'd1;
    end else if (sound_pipe[2]) begin
      expect_cov  = 1'b1;
      expect_step = 2'd2;
    end else if (sound_pipe[3]) begin
      expect_cov  = 1'b1;
      expect_step = 2'd3;
    end else begin
      expect_issue = 1'b0;
    end
  end

  // WAIT OF AN OFFERED VECTOR
  logic [WAIT_W-1:0] wait_cycles = '0;

  always_ff @(posedge clk) begin
    if (init || !ing_mac_vec_valid || accept) begin
      wait_cycles <= '0;
    end else if (wait_cycles != '1) begin
      wait_cycles <= wait_cycles + WAIT_W'(1);
    end
  end

  // A DL vector waits only for the operation in progress, unless UL vectors are offered.
  localparam int unsigned DL_WAIT_BOUND = 4;

  logic [2:0] dl_wait_cycles = '0;

  always_ff @(posedge clk) begin
    if (init || !dl_mac_vec_valid || accept_dl || ing_mac_vec_valid) begin
      dl_wait_cycles <= '0;
    end else if (dl_wait_cycles != '1) begin
      dl_wait_cycles <= dl_wait_cycles + 3'd1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init && !PROGRESS) begin
      // every combined vector leaves exactly L_MAC cycles after it was taken, unchanged
      a_beam_once : assert (beam_valid == data_pipe[L_MAC-1]);
      if (beam_valid) a_beam_desc : assert (beam_desc == desc_pipe[L_MAC-1]);

      // every taken vector is issued for exactly its own cycles, one operation at a time
      a_issue_valid : assert (issue_valid == expect_issue);
      if (issue_valid)
        a_issue_kind :
        assert ((issue_cov == expect_cov) && (issue_dl == expect_dl) && (issue_step == expect_step));
      a_issue_overlap :
      assert (!(data_pipe[0] || sound_pipe[0] || precode_pipe[0]) ||
              !(data_pipe[1] || sound_pipe[1] || precode_pipe[1] || sound_pipe[2] || sound_pipe[3]));

      // every precoded DL vector leaves exactly L_MAC_DL cycles after it was taken, unchanged
      a_dl_once : assert (dl_valid == precode_pipe[L_MAC_DL-1]);
      if (dl_valid) a_dl_desc : assert (dl_desc == dl_desc_pipe[L_MAC_DL-1]);

      // a mismatched vector is dropped and counted once, in its own direction
      a_drop_counted : assert (alarm.sched_drop == drop_owed);
      a_dl_drop_counted : assert (alarm.dl_sched_drop == dl_drop_owed);

      // UL goes first, one take at a time, nothing while disabled or in soft reset
      if (accept_dl) a_ul_first : assert (!ing_mac_vec_valid);
      a_one_take : assert (!(accept && accept_dl));
      if (accept) a_take_allowed : assert (ctl_all_enable && !ctl_all_soft_reset);
      if (accept_dl) a_dl_take_allowed : assert (ctl_all_enable && !ctl_all_soft_reset);
    end

    // an offered vector is taken within the bound
    if (!init && PROGRESS) a_wait_bound : assert (wait_cycles < WAIT_W'(WAIT_BOUND));
    if (!init && PROGRESS) a_dl_wait_bound : assert (dl_wait_cycles < 3'(DL_WAIT_BOUND));
  end

endmodule
