// Assertions for cm_timing, bound into every instance.
module cm_timing_chk
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctl_all_enable,
    input logic                           scs30,
    input logic                           tim_ing_ul_valid,
    input logic                           tim_ing_ul_sym_start,
    input logic          [    SLOT_W-1:0] tim_ing_ul_slot,
    input logic          [  SYMBOL_W-1:0] tim_ing_ul_symbol,
    input logic          [ABS_SLOT_W-1:0] tim_ing_ul_abs_slot,
    input logic                           tim_ing_dl_valid,
    input logic          [    SLOT_W-1:0] tim_ing_dl_slot,
    input logic          [  SYMBOL_W-1:0] tim_ing_dl_symbol,
    input logic                           tim_ws_ul_slot_start,
    input logic                           tim_ws_dl_slot_start,
    input logic                           tim_all_realign,
    input logic                           tim_ctl_commit_done,
    input logic                           ctl_tim_commit_req,
    input cm_epoch_cfg_t                  ctl_tim_epoch_cfg,
    input cm_epoch_t                      tim_all_ul_epoch_cur,
    input cm_epoch_t                      tim_all_ul_epoch_next,
    input logic          [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    input logic          [ABS_SLOT_W-1:0] tim_ws_dl_abs_slot,
    input logic          [           3:0] commit_age,
    input logic                           tim_ing_dl_hold,
    input logic                           tim_ws_epoch_commit,
    input logic                           tim_ws_epoch_retire
);

  logic [SLOT_W-1:0] slots;

  assign slots = scs30 ? SLOT_W'(SLOTS_PER_FRAME_MAX) : SLOT_W'(SLOTS_PER_FRAME_MAX / 2);

  // POSITION RANGE
  a_ul_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ing_ul_valid |-> (tim_ing_ul_slot < slots) && (tim_ing_ul_symbol < SYMBOL_W'(SYMBOLS_PER_SLOT)));

  a_dl_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ing_dl_valid |-> (tim_ing_dl_slot < slots) && (tim_ing_dl_symbol < SYMBOL_W'(SYMBOLS_PER_SLOT)));

  if (!TRX_EN) begin : g_ul_only
    a_no_dl_in_ul :
    assert property (@(posedge clk) disable iff (!rst_n)
      !tim_ing_dl_valid && !tim_ws_dl_slot_start && !tim_ing_dl_hold);
  end

  a_hold_needs_position :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ing_dl_hold |-> $past(ctl_all_enable));

  // BOUNDARIES
  a_slot_start_is_symbol_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ws_ul_slot_start |-> tim_ing_ul_valid && tim_ing_ul_sym_start && (tim_ing_ul_symbol == '0));

  a_realign_is_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_all_realign |-> tim_ing_ul_sym_start && (tim_ing_ul_slot == '0) && (tim_ing_ul_symbol == '0));

  a_abs_counts_natural_boundaries :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ws_ul_slot_start && $past(
      tim_ing_ul_valid
  ) |-> tim_ing_ul_abs_slot == $past(
      tim_ing_ul_abs_slot
  ) + 1'b1);

  a_abs_steady_inside_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ing_ul_valid && $past(
      tim_ing_ul_valid
  ) && !tim_ws_ul_slot_start |-> $stable(
      tim_ing_ul_abs_slot
  ));

  // COMMIT
  a_done_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ctl_commit_done |=> !tim_ctl_commit_done);

  a_epoch_changes_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_enable && $past(
      ctl_all_enable
  ) && !tim_ctl_commit_done |-> $stable(
      tim_all_ul_epoch_next
  ));

  a_commit_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ctl_commit_done |-> $past(
      ctl_tim_commit_req
  ));

  a_commit_moves_next :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ctl_commit_done && $past(
      ctl_all_enable
  ) |-> (tim_all_ul_epoch_cur == $past(
      tim_all_ul_epoch_next
  )) && (tim_all_ul_epoch_next.cfg == $past(
      ctl_tim_epoch_cfg
  )));

  a_commit_on_lead_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ctl_commit_done && $past(
      ctl_all_enable
  ) |=> (TRX_EN ? tim_ws_dl_slot_start : tim_ws_ul_slot_start) &&
      ((TRX_EN ? tim_ws_dl_abs_slot : tim_ws_ul_abs_slot) == $past(
      tim_all_ul_epoch_next.first_slot
  )));

  a_disabled_epochs_follow_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ctl_all_enable
  ) && $past(
      rst_n
  ) |-> (tim_all_ul_epoch_cur.cfg == $past(
      ctl_tim_epoch_cfg
  )) && (tim_all_ul_epoch_next.cfg == $past(
      ctl_tim_epoch_cfg
  )) && (tim_all_ul_epoch_next.first_slot == '0));

  a_epoch_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(tim_ws_epoch_commit && tim_ws_epoch_retire));

  a_commit_pulse_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ws_epoch_commit |-> tim_ctl_commit_done);

  a_retire_moves_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ws_epoch_retire |-> (tim_all_ul_epoch_cur == tim_all_ul_epoch_next) && $stable(
      tim_all_ul_epoch_next
  ));

  a_age_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit_age <= 4'd8);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tim_ing_ul_valid,
        tim_ing_ul_sym_start,
        tim_ws_ul_slot_start,
        tim_ws_dl_slot_start,
        tim_all_realign,
        tim_ctl_commit_done
      }
  ));

endmodule

bind cm_timing cm_timing_chk #(.TRX_EN(TRX_EN)) u_cm_timing_chk (.*);
