// Shadow commit properties of the timing unit, bound into every instance for simulation.
module cm_timing_commit_sva
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               ctl_all_enable,
    input cm_epoch_cfg_t                                                      ctl_tim_epoch_cfg,
    input logic          [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table,
    input logic                                                               ctl_tim_commit_req,
    input logic                                                               tim_ctl_commit_done,
    input logic                                                               tim_ws_ul_slot_start,
    input logic          [         ABS_SLOT_W-1:0]                            tim_ws_ul_abs_slot,
    input logic                                                               tim_ws_dl_slot_start,
    input logic          [         ABS_SLOT_W-1:0]                            tim_ws_dl_abs_slot,
    input cm_epoch_t                                                          tim_all_ul_epoch_cur,
    input cm_epoch_t                                                          tim_all_ul_epoch_next,
    input logic          [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] table_cur,
    input logic          [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] table_next,
    input logic                                                               lead_start,
    input logic          [         ABS_SLOT_W-1:0]                            lead_abs,
    input logic          [                    3:0]                            commit_age,
    input logic                                                               tim_seq_restart
);

  localparam logic [3:0] COMMIT_GAP = 4'd8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REFERENCE COMMIT GAP
  logic                  lead_pulse;
  logic [ABS_SLOT_W-1:0] lead_pulse_abs;
  logic [           3:0] gap;
  logic                  eligible;
  logic                  take;

  assign lead_pulse     = TRX_EN ? tim_ws_dl_slot_start : tim_ws_ul_slot_start;
  assign lead_pulse_abs = TRX_EN ? tim_ws_dl_abs_slot : tim_ws_ul_abs_slot;
  assign eligible       = ctl_all_enable && lead_start && (gap >= COMMIT_GAP - 4'd1);
  assign take           = eligible && ctl_tim_commit_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= COMMIT_GAP;
    end else if (!ctl_all_enable) begin
      gap <= COMMIT_GAP;
    end else if (take) begin
      gap <= '0;
    end else if (lead_start && (gap < COMMIT_GAP)) begin
      gap <= gap + 4'd1;
    end
  end

  // BOUNDARY PIPELINE
  a_pulse_follows_flag :
  assert property (lead_start && ctl_all_enable |-> ##2 (lead_pulse && (lead_pulse_abs == $past(lead_abs, 2))));

  a_no_pulse_without_flag :
  assert property (!(lead_start && ctl_all_enable) |-> ##2 !lead_pulse);

  // COMMIT
  a_take_next :
  assert property (take |=> (tim_all_ul_epoch_next.cfg == $past(
      ctl_tim_epoch_cfg
  )) && (tim_all_ul_epoch_next.first_slot == $past(
      lead_abs
  )) && (table_next == $past(
      ctl_tim_sym_table
  )));

  a_take_cur :
  assert property (take |=> (tim_all_ul_epoch_cur == $past(
      tim_all_ul_epoch_next
  )) && (table_cur == $past(
      table_next
  )));

  a_retire :
  assert property (eligible && !ctl_tim_commit_req |=> (tim_all_ul_epoch_cur == $past(
      tim_all_ul_epoch_next
  )) && (table_cur == $past(
      table_next
  )) && $stable(
      tim_all_ul_epoch_next
  ) && $stable(
      table_next
  ));

  a_hold :
  assert property (ctl_all_enable && !eligible |=> $stable(
      tim_all_ul_epoch_cur
  ) && $stable(
      tim_all_ul_epoch_next
  ) && $stable(
      table_cur
  ) && $stable(
      table_next
  ));

  a_done_on_take :
  assert property (ctl_all_enable |=> (tim_ctl_commit_done == $past(take)));

  a_restart_on_take :
  assert property (take && ctl_tim_epoch_cfg.restart |=> tim_seq_restart);

  a_restart_on_disabled_done :
  assert property (tim_ctl_commit_done && !$past(
      ctl_all_enable
  ) && $past(
      ctl_tim_epoch_cfg.restart
  ) |-> tim_seq_restart);

  a_restart_only_on_done :
  assert property (tim_seq_restart |-> tim_ctl_commit_done && $past(ctl_tim_epoch_cfg.restart));

  a_done_needs_request :
  assert property (tim_ctl_commit_done |-> $past(ctl_tim_commit_req));

  // DISABLED
  a_disabled_follow :
  assert property (!ctl_all_enable |=> (tim_all_ul_epoch_cur.cfg == $past(
      ctl_tim_epoch_cfg
  )) && (tim_all_ul_epoch_cur.first_slot == '0) && (tim_all_ul_epoch_next.cfg == $past(
      ctl_tim_epoch_cfg
  )) && (tim_all_ul_epoch_next.first_slot == '0) && (table_cur == $past(
      ctl_tim_sym_table
  )) && (table_next == $past(
      ctl_tim_sym_table
  )));

  a_disabled_done :
  assert property (!ctl_all_enable && ctl_tim_commit_req |=> tim_ctl_commit_done || $past(
      tim_ctl_commit_done
  ));

  // GAP
  a_gap_matches :
  assert property (gap == commit_age);

endmodule

bind cm_timing cm_timing_commit_sva #(
    .TRX_EN(TRX_EN)
) u_cm_timing_commit_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_all_enable       (ctl_all_enable),
    .ctl_tim_epoch_cfg    (ctl_tim_epoch_cfg),
    .ctl_tim_sym_table    (ctl_tim_sym_table),
    .ctl_tim_commit_req   (ctl_tim_commit_req),
    .tim_ctl_commit_done  (tim_ctl_commit_done),
    .tim_ws_ul_slot_start (tim_ws_ul_slot_start),
    .tim_ws_ul_abs_slot   (tim_ws_ul_abs_slot),
    .tim_ws_dl_slot_start (tim_ws_dl_slot_start),
    .tim_ws_dl_abs_slot   (tim_ws_dl_abs_slot),
    .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
    .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
    .table_cur            (table_cur),
    .table_next           (table_next),
    .lead_start           (lead_start),
    .lead_abs             (lead_abs),
    .commit_age           (commit_age),
    .tim_seq_restart      (tim_seq_restart)
);
