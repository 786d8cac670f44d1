// Assertions of the weight store: bank ownership and activation.
module cm_weight_store_chk
  import cm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sel_ws_wr_valid,
    input logic [  SUBBAND_W-1:0] sel_ws_wr_subband,
    input logic                   sel_ws_wr_bank,
    input logic                   tim_ws_ul_slot_valid,
    input logic                   ctl_all_soft_reset,
    input logic                   seq_ws_set_valid,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_keep,
    input logic [SUBBAND_MAX-1:0] active,
    input logic                   pend_valid,
    input logic [SUBBAND_MAX-1:0] pend_mask,
    input logic                   switch_valid,
    input logic [SUBBAND_MAX-1:0] switch_mask,
    input logic                   released
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OWNERSHIP
  a_no_write_to_active :
  assert property (sel_ws_wr_valid |-> sel_ws_wr_bank != active[sel_ws_wr_subband]);

  a_no_write_to_pending :
  assert property (sel_ws_wr_valid |-> !(pend_valid && pend_mask[sel_ws_wr_subband]));

  a_no_write_to_unreleased :
  assert property (sel_ws_wr_valid |-> !(switch_valid && !released && switch_mask[sel_ws_wr_subband]));

  a_one_set_waits :
  assert property (seq_ws_set_valid && (seq_ws_set_mask & ~seq_ws_set_keep) != '0 |-> !pend_valid);

  // ACTIVATION
  a_switch_at_boundary :
  assert property (active != $past(active) |-> $past(tim_ws_ul_slot_valid && !ctl_all_soft_reset));

  a_switch_is_pending_set :
  assert property (active != $past(
      active
  ) |-> (active ^ $past(
      active
  )) == $past(
      pend_mask
  ) && $past(
      pend_valid
  ));

endmodule

bind cm_weight_store cm_weight_store_chk u_cm_weight_store_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sel_ws_wr_valid     (sel_ws_wr_valid),
    .sel_ws_wr_subband   (sel_ws_wr_subband),
    .sel_ws_wr_bank      (sel_ws_wr_bank),
    .tim_ws_ul_slot_valid(tim_ws_ul_slot_valid),
    .ctl_all_soft_reset  (ctl_all_soft_reset),
    .seq_ws_set_valid    (seq_ws_set_valid),
    .seq_ws_set_mask     (seq_ws_set_mask),
    .seq_ws_set_keep     (seq_ws_set_keep),
    .active              (active),
    .pend_valid          (pend_valid),
    .pend_mask           (pend_mask),
    .switch_valid        (switch_valid),
    .switch_mask         (switch_mask),
    .released            (released)
);
