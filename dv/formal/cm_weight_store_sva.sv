// Bank ownership and activation properties of the weight store, bound for simulation.
module cm_weight_store_sva
  import cm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctl_all_soft_reset,
    input logic                   sel_ws_wr_valid,
    input logic [  SUBBAND_W-1:0] sel_ws_wr_subband,
    input logic                   sel_ws_wr_bank,
    input logic                   mac_ws_rd_valid,
    input logic [ ABS_SLOT_W-1:0] mac_ws_rd_abs_slot,
    input logic                   mac_ws_ul_idle,
    input logic                   tim_ws_ul_slot_valid,
    input logic [ ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    input logic                   seq_ws_set_valid,
    input logic [ ABS_SLOT_W-1:0] seq_ws_set_abs_slot,
    input logic [            2:0] seq_ws_set_d_delay,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_keep,
    input logic [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input logic [SUBBAND_MAX-1:0] active,
    input logic                   pend_valid,
    input logic [SUBBAND_MAX-1:0] pend_mask,
    input logic [SUBBAND_MAX-1:0] switch_mask,
    input logic                   switch_valid,
    input logic                   released
);

  localparam int unsigned D_MAX = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REFERENCE OF THE PENDING SET AND THE OLD BANKS
  logic [SUBBAND_MAX-1:0] set_switch;
  logic                   pending;
  logic [ ABS_SLOT_W-1:0] pending_go_live;
  logic [SUBBAND_MAX-1:0] pending_switch;
  logic [ ABS_SLOT_W-1:0] go_live_distance;
  logic                   due;
  logic                   switch_open;
  logic [ ABS_SLOT_W-1:0] switch_slot;
  logic [ ABS_SLOT_W-1:0] read_distance;
  logic                   release_now;
  logic [            3:0] pending_boundaries;
  logic [            3:0] open_boundaries;

  assign set_switch = seq_ws_set_mask & ~seq_ws_set_keep;
  assign go_live_distance = tim_ws_ul_abs_slot - pending_go_live;
  assign due = tim_ws_ul_slot_valid && pending && !ctl_all_soft_reset && !go_live_distance[ABS_SLOT_W-1];
  assign read_distance = mac_ws_rd_abs_slot - switch_slot;
  assign release_now = tim_ws_ul_slot_valid || ctl_all_soft_reset || mac_ws_ul_idle ||
      (mac_ws_rd_valid && !read_distance[ABS_SLOT_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending            <= 1'b0;
      pending_go_live    <= '0;
      pending_switch     <= '0;
      switch_open        <= 1'b0;
      switch_slot        <= '0;
      pending_boundaries <= '0;
      open_boundaries    <= '0;
    end else begin
      if (ctl_all_soft_reset || due) begin
        pending <= 1'b0;
      end else if (seq_ws_set_valid && (set_switch != '0)) begin
        pending         <= 1'b1;
        pending_go_live <= seq_ws_set_abs_slot + ABS_SLOT_W'(seq_ws_set_d_delay);
        pending_switch  <= set_switch;
      end

      if (due) begin
        switch_open <= 1'b1;
        switch_slot <= tim_ws_ul_abs_slot;
      end else if (release_now) begin
        switch_open <= 1'b0;
      end

      if (!pend_valid) begin
        pending_boundaries <= '0;
      end else if (tim_ws_ul_slot_valid) begin
        pending_boundaries <= pending_boundaries + 4'd1;
      end

      if (!(switch_valid && !released) || due) begin
        open_boundaries <= '0;
      end else if (tim_ws_ul_slot_valid) begin
        open_boundaries <= open_boundaries + 4'd1;
      end
    end
  end

  // OWNERSHIP
  a_write_not_active :
  assert property (sel_ws_wr_valid |-> sel_ws_wr_bank != active[sel_ws_wr_subband]);

  a_write_not_pending :
  assert property (sel_ws_wr_valid |-> !(pending && pending_switch[sel_ws_wr_subband]));

  a_write_not_old :
  assert property (sel_ws_wr_valid |-> !(switch_open && switch_mask[sel_ws_wr_subband]));

  a_pending_matches :
  assert property ((pending == pend_valid) && (!pending || (pending_switch == pend_mask)));

  // ACTIVATION
  a_switch_whole :
  assert property (due |=> active == $past(active ^ pending_switch));

  a_switch_only_due :
  assert property (!due |=> $stable(active));

  // BOUNDED WAIT
  a_release_frees :
  assert property (switch_open && !due && release_now && !pending && !seq_ws_set_valid |=>
      ws_seq_bank_free == '1);

  a_pending_bound :
  assert property (pending_boundaries <= 4'(D_MAX));

  a_release_bound :
  assert property (open_boundaries <= 4'd1);

endmodule

bind cm_weight_store cm_weight_store_sva u_cm_weight_store_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_all_soft_reset  (ctl_all_soft_reset),
    .sel_ws_wr_valid     (sel_ws_wr_valid),
    .sel_ws_wr_subband   (sel_ws_wr_subband),
    .sel_ws_wr_bank      (sel_ws_wr_bank),
    .mac_ws_rd_valid     (mac_ws_rd_valid),
    .mac_ws_rd_abs_slot  (mac_ws_rd_abs_slot),
    .mac_ws_ul_idle      (mac_ws_ul_idle),
    .tim_ws_ul_slot_valid(tim_ws_ul_slot_valid),
    .tim_ws_ul_abs_slot  (tim_ws_ul_abs_slot),
    .seq_ws_set_valid    (seq_ws_set_valid),
    .seq_ws_set_abs_slot (seq_ws_set_abs_slot),
    .seq_ws_set_d_delay  (seq_ws_set_d_delay),
    .seq_ws_set_mask     (seq_ws_set_mask),
    .seq_ws_set_keep     (seq_ws_set_keep),
    .ws_seq_bank_free    (ws_seq_bank_free),
    .active              (active),
    .pend_valid          (pend_valid),
    .pend_mask           (pend_mask),
    .switch_mask         (switch_mask),
    .switch_valid        (switch_valid),
    .released            (released)
);
