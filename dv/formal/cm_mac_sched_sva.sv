// Scheduler properties of the MAC array, bound into every instance for simulation.
module cm_mac_sched_sva
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ctl_all_enable,
    input logic               ctl_all_soft_reset,
    input logic               ing_mac_vec_valid,
    input logic               mac_ing_vec_ready,
    input cm_vec_desc_t       ing_mac_vec_desc,
    input logic               dl_mac_vec_valid,
    input logic               mac_dl_vec_ready,
    input cm_vec_desc_t       dl_mac_vec_desc,
    input logic               mac_egr_beam_valid,
    input cm_vec_desc_t       mac_egr_beam_desc,
    input logic               mac_egr_dl_valid,
    input cm_vec_desc_t       mac_egr_dl_desc,
    input logic               cov_mac_drain_ready,
    input logic               mac_ctl_sched_drop,
    input logic               mac_ctl_dl_sched_drop,
    input logic               issue_valid_s0,
    input logic               issue_cov_s0,
    input logic               issue_dl_s0,
    input logic         [1:0] issue_step_s0
);

  localparam int unsigned L_MAC = 9;
  localparam int unsigned L_MAC_DL = 10;
  localparam int unsigned DL_WAIT_BOUND = 4;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned DRAIN_BEATS = (ENTRIES + 15) / 16;
  localparam int unsigned COPY_AFTER_LAST = 7;
  localparam int unsigned COPY_AFTER_CLOSE = 3;
  localparam int unsigned WAIT_BOUND = 3 + (COPY_AFTER_LAST + DRAIN_BEATS + 1) + 1 +
      (COPY_AFTER_CLOSE + 1 + DRAIN_BEATS + 1) + 1;
  localparam int unsigned COUNT_W = 10;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic accept;
  logic take_data;
  logic take_sound;
  logic take_other;
  logic last_step;

  assign accept     = ing_mac_vec_valid && mac_ing_vec_ready;
  assign take_data  = accept && (ing_mac_vec_desc.sym_type == SYM_UL_DATA);
  assign take_sound = accept && (ing_mac_vec_desc.sym_type == SYM_UL_SOUND);
  assign take_other = accept && !take_data && !take_sound;
  assign last_step  = issue_cov_s0 ? (issue_step_s0 == 2'd3) : (issue_step_s0 == 2'd1);

  logic accept_dl;
  logic take_precode;
  logic take_dl_other;

  assign accept_dl     = dl_mac_vec_valid && mac_dl_vec_ready;
  assign take_precode  = accept_dl && (dl_mac_vec_desc.sym_type == SYM_DL);
  assign take_dl_other = accept_dl && !take_precode;

  // BEAMS
  a_beam_once :
  assert property (take_data |-> ##L_MAC(mac_egr_beam_valid && (mac_egr_beam_desc == $past(
      ing_mac_vec_desc, L_MAC
  ))));

  a_beam_needs_take :
  assert property (mac_egr_beam_valid |-> $past(take_data, L_MAC));

  // ANTENNAS
  a_dl_once :
  assert property (take_precode |-> ##L_MAC_DL(mac_egr_dl_valid && (mac_egr_dl_desc == $past(
      dl_mac_vec_desc, L_MAC_DL
  ))));

  a_dl_needs_take :
  assert property (mac_egr_dl_valid |-> $past(take_precode, L_MAC_DL));

  // ISSUE
  a_issue_data :
  assert property (take_data |=> (issue_valid_s0 && !issue_cov_s0 && !issue_dl_s0 && (issue_step_s0 == 2'd0))
                             ##1 (issue_valid_s0 && !issue_cov_s0 && !issue_dl_s0 && (issue_step_s0 == 2'd1)));

  a_issue_precode :
  assert property (take_precode |=> (issue_valid_s0 && !issue_cov_s0 && issue_dl_s0 && (issue_step_s0 == 2'd0))
                                ##1 (issue_valid_s0 && !issue_cov_s0 && issue_dl_s0 && (issue_step_s0 == 2'd1)));

  a_issue_sound :
  assert property (take_sound |=> (issue_valid_s0 && issue_cov_s0 && (issue_step_s0 == 2'd0))
                              ##1 (issue_valid_s0 && issue_cov_s0 && (issue_step_s0 == 2'd1))
                              ##1 (issue_valid_s0 && issue_cov_s0 && (issue_step_s0 == 2'd2))
                              ##1 (issue_valid_s0 && issue_cov_s0 && (issue_step_s0 == 2'd3)));

  a_issue_needs_take :
  assert property (issue_valid_s0 && (issue_step_s0 == 2'd0) |-> $past(
      take_data || take_sound || take_precode
  ));

  a_issue_steps_chain :
  assert property (issue_valid_s0 && (issue_step_s0 != 2'd0) |-> $past(
      issue_valid_s0
  ) && (issue_step_s0 == $past(
      issue_step_s0
  ) + 2'd1) && (issue_cov_s0 == $past(
      issue_cov_s0
  )));

  a_one_operation :
  assert property (accept || accept_dl |-> !issue_valid_s0 || last_step);

  a_take_allowed :
  assert property (accept || accept_dl |-> ctl_all_enable && !ctl_all_soft_reset);

  // UL AHEAD OF DL
  a_ul_first :
  assert property (accept_dl |-> !ing_mac_vec_valid);

  a_one_take :
  assert property (!(accept && accept_dl));

  // DROPS
  a_drop_counted :
  assert property (take_other |=> mac_ctl_sched_drop);

  a_drop_needs_take :
  assert property (mac_ctl_sched_drop |-> $past(take_other));

  a_dl_drop_counted :
  assert property (take_dl_other |=> mac_ctl_dl_sched_drop);

  a_dl_drop_needs_take :
  assert property (mac_ctl_dl_sched_drop |-> $past(take_dl_other));

  // PROGRESS
  // The bound holds once the drain has been ready, and the block enabled and out of soft reset,
  // for long enough that no drain delayed by an earlier stall is still running.
  logic [COUNT_W-1:0] wait_cycles;
  logic [COUNT_W-1:0] steady_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles   <= '0;
      steady_cycles <= '0;
    end else begin
      if (!ing_mac_vec_valid || accept) begin
        wait_cycles <= '0;
      end else if (wait_cycles != '1) begin
        wait_cycles <= wait_cycles + COUNT_W'(1);
      end
      if (!cov_mac_drain_ready || !ctl_all_enable || ctl_all_soft_reset) begin
        steady_cycles <= '0;
      end else if (steady_cycles != '1) begin
        steady_cycles <= steady_cycles + COUNT_W'(1);
      end
    end
  end

  a_wait_bound :
  assert property ((steady_cycles >= COUNT_W'(2 * WAIT_BOUND)) |-> (wait_cycles < COUNT_W'(WAIT_BOUND)));

  // A DL vector waits only for the operation in progress while no UL vector is offered.
  logic [2:0] dl_wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_wait_cycles <= '0;
    end else if (!dl_mac_vec_valid || accept_dl || ing_mac_vec_valid) begin
      dl_wait_cycles <= '0;
    end else if (dl_wait_cycles != '1) begin
      dl_wait_cycles <= dl_wait_cycles + 3'd1;
    end
  end

  a_dl_wait_bound :
  assert property (ctl_all_enable && !ctl_all_soft_reset |-> dl_wait_cycles < 3'(DL_WAIT_BOUND));

endmodule

bind cm_mac_array cm_mac_sched_sva #(
    .N_ANT(N_ANT)
) u_cm_mac_sched_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_all_enable       (ctl_all_enable),
    .ctl_all_soft_reset   (ctl_all_soft_reset),
    .ing_mac_vec_valid    (ing_mac_vec_valid),
    .mac_ing_vec_ready    (mac_ing_vec_ready),
    .ing_mac_vec_desc     (ing_mac_vec_desc),
    .dl_mac_vec_valid     (dl_mac_vec_valid),
    .mac_dl_vec_ready     (mac_dl_vec_ready),
    .dl_mac_vec_desc      (dl_mac_vec_desc),
    .mac_egr_beam_valid   (mac_egr_beam_valid),
    .mac_egr_beam_desc    (mac_egr_beam_desc),
    .mac_egr_dl_valid     (mac_egr_dl_valid),
    .mac_egr_dl_desc      (mac_egr_dl_desc),
    .cov_mac_drain_ready  (cov_mac_drain_ready),
    .mac_ctl_sched_drop   (mac_ctl_alarm.sched_drop),
    .mac_ctl_dl_sched_drop(mac_ctl_alarm.dl_sched_drop),
    .issue_valid_s0       (issue_valid_s0),
    .issue_cov_s0         (issue_cov_s0),
    .issue_dl_s0          (issue_dl_s0),
    .issue_step_s0        (issue_step_s0)
);
