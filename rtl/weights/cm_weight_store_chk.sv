// Assertions of the weight store: bank ownership, activation and the bounded wait for a bank.
module cm_weight_store_chk
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0,
    localparam int unsigned N_DIR = TRX_EN ? 2 : 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ctl_all_enable,
    input logic                                         ctl_all_soft_reset,
    input logic                                         sel_ws_wr_valid,
    input logic      [  SUBBAND_W-1:0]                  sel_ws_wr_subband,
    input logic                                         sel_ws_wr_bank,
    input logic                                         tim_ws_ul_slot_valid,
    input logic                                         tim_ws_dl_slot_start,
    input logic      [ ABS_SLOT_W-1:0]                  tim_ws_dl_abs_slot,
    input logic                                         seq_ws_set_valid,
    input logic      [SUBBAND_MAX-1:0]                  seq_ws_set_mask,
    input logic      [SUBBAND_MAX-1:0]                  seq_ws_set_keep,
    input logic      [SUBBAND_MAX-1:0]                  ws_seq_bank_free,
    input logic      [      N_DIR-1:0][SUBBAND_MAX-1:0] active,
    input logic                                         pend_valid,
    input logic      [SUBBAND_MAX-1:0]                  pend_mask,
    input logic      [      N_DIR-1:0]                  switch_valid,
    input logic      [      N_DIR-1:0][SUBBAND_MAX-1:0] switch_mask,
    input logic      [      N_DIR-1:0]                  released,
    input logic                                         seq_ws_bank_wait,
    input logic                                         ctl_all_ant_change,
    input logic                                         ws_ctl_deadline,
    input logic                                         ws_ctl_superseded,
    input logic      [      N_DIR-1:0]                  pend_live,
    input logic                                         pend_late,
    input logic      [      N_DIR-1:0]                  go_live,
    input logic      [SUBBAND_MAX-1:0][            1:0] loaded
);

  localparam int unsigned D_MAX = 4;
  // A complete set goes live within D_MAX leading boundaries, and its old banks are released by the
  // next boundary of each direction. In TRX the first DL pulse after enable can add one boundary.
  localparam int unsigned WAIT_BOUND = TRX_EN ? D_MAX + 2 : D_MAX + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // LEADING BOUNDARIES, COUNTED APART FROM THE DESIGN
  // A DL pulse to a slot number already entered is not a boundary.
  logic                  lead_new;
  logic                  dl_seen;
  logic [ABS_SLOT_W-1:0] dl_last;
  logic [ABS_SLOT_W-1:0] dl_step;

  assign dl_step = tim_ws_dl_abs_slot - dl_last;

  if (TRX_EN) begin : g_lead_dl
    assign lead_new   = tim_ws_dl_slot_start && (!dl_seen || (dl_step != '0 && !dl_step[ABS_SLOT_W-1]));
  end else begin : g_lead_ul
    // The DL boundary count serves TRX only
    logic unused_dl_count;
    assign lead_new = tim_ws_ul_slot_valid;
    assign unused_dl_count = ^{dl_seen, dl_step};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_seen <= 1'b0;
      dl_last <= '0;
    end else if (!ctl_all_enable) begin
      dl_seen <= 1'b0;
    end else if (tim_ws_dl_slot_start && lead_new) begin
      dl_seen <= 1'b1;
      dl_last <= tim_ws_dl_abs_slot;
    end
  end

  // OWNERSHIP
  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_dir
    a_no_write_to_active :
    assert property (sel_ws_wr_valid |-> sel_ws_wr_bank != active[dir][sel_ws_wr_subband]);

    a_no_write_to_unreleased :
    assert property (sel_ws_wr_valid |->
        !(switch_valid[dir] && !released[dir] && switch_mask[dir][sel_ws_wr_subband]));

    a_switch_is_pending_set :
    assert property (active[dir] != $past(
        active[dir]
    ) |-> (active[dir] ^ $past(
        active[dir]
    )) == $past(
        pend_mask
    ) && $past(
        pend_valid
    ));
  end

  a_no_write_to_pending :
  assert property (sel_ws_wr_valid |-> !(pend_valid && pend_mask[sel_ws_wr_subband]));

  a_one_set_waits :
  assert property (seq_ws_set_valid && (seq_ws_set_mask & ~seq_ws_set_keep) != '0 |-> !pend_valid);

  // SUPERSEDE
  logic flush;
  logic late_set_blocks;

  assign flush = ctl_all_soft_reset || ctl_all_ant_change;
  assign late_set_blocks = seq_ws_bank_wait && pend_valid && pend_late && pend_live == '0
      && go_live == '0 && !flush;

  a_late_set_gives_way :
  assert property (late_set_blocks |=> !pend_valid && ws_ctl_superseded);

  a_supersede_only_late_set :
  assert property (ws_ctl_superseded |-> $past(late_set_blocks));

  a_supersede_keeps_pointers :
  assert property (late_set_blocks |=> $stable(active));

  a_supersede_alarm :
  assert property (ws_ctl_superseded |-> ws_ctl_deadline);

  // ANTENNA COUNT CHANGE
  a_retire_unloads :
  assert property (ctl_all_ant_change |=> loaded == '0);

  a_retire_flushes :
  assert property (ctl_all_ant_change |=> !pend_valid);

  // ACTIVATION
  a_ul_switch_at_boundary :
  assert property (active[0] != $past(
      active[0]
  ) |-> $past(
      tim_ws_ul_slot_valid && !flush
  ) || $past(
      flush
  ));

  if (TRX_EN) begin : g_trx
    a_dl_switch_at_boundary :
    assert property (active[1] != $past(active[1]) |-> $past(lead_new && !flush) || $past(flush));

    // UL never takes a set that DL has not taken
    a_ul_after_dl :
    assert property (pend_valid && pend_live[0] |-> pend_live[1]);

    a_dl_repeat_harmless :
    assert property (tim_ws_dl_slot_start && !lead_new && !ctl_all_soft_reset |=> $stable(
        active[1]
    ) && $stable(
        switch_valid[1]
    ));

    // Both directions name the same bank once no set is between its two activations.
    a_pointers_agree :
    assert property (!pend_valid |-> active[0] == active[1]);

    a_pointers_split_by_pending_set :
    assert property (pend_valid |-> (active[0] ^ active[1]) == '0 || (active[0] ^ active[1]) == pend_mask);
  end

  // BOUNDED WAIT FOR A BANK
  for (genvar subband = 0; subband < SUBBAND_MAX; subband++) begin : g_wait
    logic [3:0] blocked_boundaries;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        blocked_boundaries <= '0;
      end else if (ws_seq_bank_free[subband]) begin
        blocked_boundaries <= '0;
      end else if (lead_new && blocked_boundaries != '1) begin
        blocked_boundaries <= blocked_boundaries + 4'd1;
      end
    end

    a_wait_bounded :
    assert property (blocked_boundaries <= 4'(WAIT_BOUND));
  end

endmodule

bind cm_weight_store cm_weight_store_chk #(
    .TRX_EN(TRX_EN)
) u_cm_weight_store_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_all_enable      (ctl_all_enable),
    .ctl_all_soft_reset  (ctl_all_soft_reset),
    .sel_ws_wr_valid     (sel_ws_wr_valid),
    .sel_ws_wr_subband   (sel_ws_wr_subband),
    .sel_ws_wr_bank      (sel_ws_wr_bank),
    .tim_ws_ul_slot_valid(tim_ws_ul_slot_valid),
    .tim_ws_dl_slot_start(tim_ws_dl_slot_start),
    .tim_ws_dl_abs_slot  (tim_ws_dl_abs_slot),
    .seq_ws_set_valid    (seq_ws_set_valid),
    .seq_ws_set_mask     (seq_ws_set_mask),
    .seq_ws_set_keep     (seq_ws_set_keep),
    .ws_seq_bank_free    (ws_seq_bank_free),
    .active              (active),
    .pend_valid          (pend_valid),
    .pend_mask           (pend_mask),
    .switch_valid        (switch_valid),
    .switch_mask         (switch_mask),
    .released            (released),
    .seq_ws_bank_wait    (seq_ws_bank_wait),
    .ctl_all_ant_change  (ctl_all_ant_change),
    .ws_ctl_deadline     (ws_ctl_alarm.deadline),
    .ws_ctl_superseded   (ws_ctl_superseded),
    .pend_live           (pend_live),
    .pend_late           (pend_late),
    .go_live             (go_live),
    .loaded              (loaded)
);
