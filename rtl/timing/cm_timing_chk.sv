// Assertions for cm_timing, bound into every instance.
module cm_timing_chk
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctl_all_enable,
    input cm_static_cfg_t                  ctl_all_static,
    input logic                            scs30,
    input logic                            tim_ing_ul_valid,
    input logic                            tim_ing_ul_sym_start,
    input logic           [    SLOT_W-1:0] tim_ing_ul_slot,
    input logic           [  SYMBOL_W-1:0] tim_ing_ul_symbol,
    input logic           [ABS_SLOT_W-1:0] tim_ing_ul_abs_slot,
    input cm_sym_type_e                    tim_ing_ul_sym_type,
    input logic                            tim_ing_dl_valid,
    input logic                            tim_ing_dl_sym_start,
    input logic           [    SLOT_W-1:0] tim_ing_dl_slot,
    input logic           [  SYMBOL_W-1:0] tim_ing_dl_symbol,
    input logic           [ABS_SLOT_W-1:0] tim_ing_dl_abs_slot,
    input logic           [           9:0] tim_ctl_ul_frame,
    input logic                            tim_ws_ul_slot_start,
    input logic                            tim_ws_dl_slot_start,
    input logic                            tim_all_realign,
    input logic                            tim_ctl_commit_done,
    input logic                            ctl_tim_commit_req,
    input cm_epoch_cfg_t                   ctl_tim_epoch_cfg,
    input cm_epoch_t                       tim_all_ul_epoch_cur,
    input cm_epoch_t                       tim_all_ul_epoch_next,
    input logic           [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    input logic           [ABS_SLOT_W-1:0] tim_ws_dl_abs_slot,
    input logic           [           3:0] commit_age,
    input logic                            tim_ing_dl_hold,
    input logic                            tim_ws_epoch_commit,
    input logic                            tim_ws_epoch_retire,
    input logic                            tim_seq_restart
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
  assert property (@(posedge clk) disable iff (!rst_n) tim_ing_dl_hold |-> tim_ing_ul_valid);

  // DL HOLD WINDOW
  // A pulse announces its frame start pulse_offset + 5 cycles ahead, so a realigned sounding symbol
  // can only have a whole lead from an offset of 127 on. The first start has no lead at all.
  localparam int unsigned RUN_W = $clog2(DL_HOLD_LEAD + DL_HOLD_TAIL + 2);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(DL_HOLD_LEAD);
  localparam logic [RUN_W-1:0] TAIL_LAST = RUN_W'(DL_HOLD_TAIL);
  localparam logic [RUN_W-1:0] NO_SOUND = RUN_W'(DL_HOLD_TAIL + 1);
  localparam logic [15:0] WHOLE_LEAD_OFFSET = 16'(DL_HOLD_LEAD - 1);

  logic             ul_sound;
  logic [RUN_W-1:0] hold_run;  // hold cycles in a row before this one
  logic [RUN_W-1:0] valid_run;  // published UL cycles in a row before this one
  logic [RUN_W-1:0] since_sound;  // cycles since the last published sounding cycle

  assign ul_sound = tim_ing_ul_valid && (tim_ing_ul_sym_type == SYM_UL_SOUND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_run    <= '0;
      valid_run   <= '0;
      since_sound <= NO_SOUND;
    end else begin
      hold_run  <= !tim_ing_dl_hold ? '0 : (hold_run == RUN_FULL) ? RUN_FULL : hold_run + 1'b1;
      valid_run <= !tim_ing_ul_valid ? '0 : (valid_run == RUN_FULL) ? RUN_FULL : valid_run + 1'b1;
      if (!tim_ing_ul_valid) since_sound <= NO_SOUND;
      else if (ul_sound) since_sound <= RUN_W'(1);
      else if (since_sound != NO_SOUND) since_sound <= since_sound + 1'b1;
    end
  end

  if (TRX_EN) begin : g_hold_window
    a_hold_lead_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
      tim_ing_ul_sym_start && ul_sound && valid_run == RUN_FULL &&
          !(tim_all_realign && ctl_all_static.pulse_offset < WHOLE_LEAD_OFFSET) |->
          tim_ing_dl_hold && hold_run == RUN_FULL);

    a_hold_during_sounding :
    assert property (@(posedge clk) disable iff (!rst_n) ul_sound |-> tim_ing_dl_hold);

    a_hold_tail_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
      tim_ing_ul_valid && since_sound <= TAIL_LAST |-> tim_ing_dl_hold);
  end

  // EVENTS ONLY WITH A VALID POSITION
  a_ul_symbol_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ing_ul_sym_start |-> tim_ing_ul_valid);

  a_dl_symbol_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ing_dl_sym_start |-> tim_ing_dl_valid);

  a_dl_slot_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ws_dl_slot_start |-> tim_ing_dl_valid);

  a_realign_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tim_all_realign |-> tim_ing_ul_valid);

  // The held counters are published together with the valid flag
  a_idle_position_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tim_ing_ul_valid |-> (tim_ing_ul_slot == '0) && (tim_ing_ul_symbol == '0) &&
        (tim_ing_ul_abs_slot == '0) && (tim_ctl_ul_frame == '0) && (tim_ing_dl_slot == '0) &&
        (tim_ing_dl_symbol == '0) && (tim_ing_dl_abs_slot == '0));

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

  // A restart is a completed commit whose new epoch carries the restart bit, whether it was taken at a
  // boundary or completed while disabled. The epochs follow the shadow while disabled, so next holds it.
  a_restart_is_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_seq_restart == (tim_ctl_commit_done && tim_all_ul_epoch_next.cfg.restart));

  // Every commit taken while enabled is marked, so none can pass a restart bit without a pulse
  a_commit_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ctl_commit_done && $past(ctl_all_enable) |-> tim_ws_epoch_commit);

  a_restart_single :
  assert property (@(posedge clk) disable iff (!rst_n) tim_seq_restart |=> !tim_seq_restart);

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
        tim_ctl_commit_done,
        tim_seq_restart
      }
  ));

endmodule

bind cm_timing cm_timing_chk #(.TRX_EN(TRX_EN)) u_cm_timing_chk (.*);
