// Bank ownership and activation properties of the weight store, bound for simulation.
module cm_weight_store_sva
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
    input logic                                         mac_ws_rd_valid,
    input logic      [ ABS_SLOT_W-1:0]                  mac_ws_rd_abs_slot,
    input cm_dir_e                                      mac_ws_rd_dir,
    input logic                                         mac_ws_ul_idle,
    input logic                                         mac_ws_dl_idle,
    input logic                                         tim_ws_ul_slot_valid,
    input logic      [ ABS_SLOT_W-1:0]                  tim_ws_ul_abs_slot,
    input logic                                         tim_ws_dl_slot_start,
    input logic      [ ABS_SLOT_W-1:0]                  tim_ws_dl_abs_slot,
    input logic                                         seq_ws_set_valid,
    input logic      [ ABS_SLOT_W-1:0]                  seq_ws_set_abs_slot,
    input logic      [            2:0]                  seq_ws_set_d_delay,
    input logic      [SUBBAND_MAX-1:0]                  seq_ws_set_mask,
    input logic      [SUBBAND_MAX-1:0]                  seq_ws_set_keep,
    input logic      [SUBBAND_MAX-1:0]                  ws_seq_bank_free,
    input logic      [      N_DIR-1:0][SUBBAND_MAX-1:0] active,
    input logic                                         pend_valid,
    input logic      [SUBBAND_MAX-1:0]                  pend_mask,
    input logic      [      N_DIR-1:0][SUBBAND_MAX-1:0] switch_mask,
    input logic                                         seq_ws_bank_wait,
    input logic                                         ctl_all_ant_change,
    input logic                                         ws_ctl_superseded,
    input cm_alarm_t                                    ws_ctl_alarm,
    input logic      [SUBBAND_MAX-1:0][            1:0] loaded
);

  localparam int unsigned D_MAX = 4;
  localparam int unsigned LEAD = N_DIR - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BOUNDARIES
  // A DL pulse to a slot number already entered is no boundary.
  logic [     N_DIR-1:0]                 boundary;
  logic [     N_DIR-1:0][ABS_SLOT_W-1:0] boundary_slot;
  logic [     N_DIR-1:0]                 idle;
  logic                                  dl_seen;
  logic [ABS_SLOT_W-1:0]                 dl_last;
  logic [ABS_SLOT_W-1:0]                 dl_step;
  logic [ABS_SLOT_W-1:0]                 lead_last;  // last leading boundary taken
  logic [ABS_SLOT_W-1:0]                 lead_after;
  logic                                  flush;

  assign flush            = ctl_all_soft_reset || ctl_all_ant_change;

  assign dl_step          = tim_ws_dl_abs_slot - dl_last;
  assign boundary[0]      = tim_ws_ul_slot_valid;
  assign boundary_slot[0] = tim_ws_ul_abs_slot;
  assign idle[0]          = mac_ws_ul_idle;

  if (TRX_EN) begin : g_dl
    assign boundary[1] = tim_ws_dl_slot_start && (!dl_seen || (dl_step != '0 && !dl_step[ABS_SLOT_W-1]));
    assign boundary_slot[1] = tim_ws_dl_abs_slot;
    assign idle[1] = mac_ws_dl_idle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_seen <= 1'b0;
      dl_last <= '0;
    end else if (!ctl_all_enable) begin
      dl_seen <= 1'b0;
    end else if (TRX_EN && boundary[LEAD]) begin
      dl_seen <= 1'b1;
      dl_last <= tim_ws_dl_abs_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_last <= '0;
    end else if (boundary[LEAD]) begin
      lead_last <= boundary_slot[LEAD];
    end
  end

  assign lead_after = boundary[LEAD] ? boundary_slot[LEAD] : lead_last;

  // REFERENCE OF THE PENDING SET AND THE OLD BANKS
  logic [SUBBAND_MAX-1:0]                 set_switch;
  logic                                   pending;
  logic [ ABS_SLOT_W-1:0]                 pending_go_live;
  logic [SUBBAND_MAX-1:0]                 pending_switch;
  logic [      N_DIR-1:0]                 pending_live;
  logic                                   pending_late;
  logic [ ABS_SLOT_W-1:0]                 set_go_live;
  logic [ ABS_SLOT_W-1:0]                 set_lateness;
  logic                                   supersede;
  logic [      N_DIR-1:0]                 reached;
  logic [      N_DIR-1:0]                 due;
  logic [      N_DIR-1:0]                 catch_up;
  logic [      N_DIR-1:0]                 switch_open;
  logic [      N_DIR-1:0][ABS_SLOT_W-1:0] switch_slot;
  logic [      N_DIR-1:0]                 release_now;
  logic                                   done_everywhere;
  logic [            3:0]                 pending_boundaries;
  logic [      N_DIR-1:0][           3:0] open_boundaries;

  assign set_switch = seq_ws_set_mask & ~seq_ws_set_keep;

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_ref
    logic [ABS_SLOT_W-1:0] go_live_distance;
    logic [ABS_SLOT_W-1:0] read_distance;
    logic                  read_here;

    assign go_live_distance = boundary_slot[dir] - pending_go_live;
    assign read_distance = mac_ws_rd_abs_slot - switch_slot[dir];
    assign read_here = mac_ws_rd_valid && (!TRX_EN || mac_ws_rd_dir == cm_dir_e'(dir));
    // In the first cycle of a soft reset the activation comes first, then the catch-up
    assign reached[dir] = boundary[dir] && pending && !pending_live[dir]
        && !go_live_distance[ABS_SLOT_W-1];
    assign catch_up[dir] = flush && pending && !pending_live[dir] && !due[dir]
        && (pending_live | due) != '0;
    assign release_now[dir] = boundary[dir] || flush || idle[dir]
        || (read_here && !read_distance[ABS_SLOT_W-1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        switch_open[dir]     <= 1'b0;
        switch_slot[dir]     <= '0;
        open_boundaries[dir] <= '0;
      end else begin
        if (due[dir]) begin
          switch_open[dir] <= 1'b1;
          switch_slot[dir] <= boundary_slot[dir];
        end else if (release_now[dir]) begin
          switch_open[dir] <= 1'b0;
        end

        if (!switch_open[dir] || due[dir]) begin
          open_boundaries[dir] <= '0;
        end else if (boundary[dir]) begin
          open_boundaries[dir] <= open_boundaries[dir] + 4'd1;
        end
      end
    end

    // OWNERSHIP
    a_write_not_active :
    assert property (sel_ws_wr_valid |-> sel_ws_wr_bank != active[dir][sel_ws_wr_subband]);

    a_write_not_old :
    assert property (sel_ws_wr_valid |-> !(switch_open[dir] && switch_mask[dir][sel_ws_wr_subband]));

    // ACTIVATION
    a_switch_whole :
    assert property (due[dir] || catch_up[dir] |=> active[dir] == $past(
        active[dir] ^ pending_switch
    ));

    a_switch_only_due :
    assert property (!due[dir] && !catch_up[dir] |=> $stable(active[dir]));

    a_release_bound :
    assert property (open_boundaries[dir] <= 4'd1);
  end

  // UL takes a set only once DL has it
  assign due[LEAD] = reached[LEAD];

  if (TRX_EN) begin : g_trail
    assign due[0] = reached[0] && (pending_live[LEAD] || reached[LEAD]);
  end

  assign done_everywhere = pending && (pending_live | due) == '1;

  // A set is late when the leading timeline has reached its go-live slot by its completion
  assign set_go_live = seq_ws_set_abs_slot + ABS_SLOT_W'(seq_ws_set_d_delay);
  assign set_lateness = lead_after - set_go_live;
  assign supersede    = seq_ws_bank_wait && pending && pending_late && pending_live == '0
      && due == '0 && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending            <= 1'b0;
      pending_go_live    <= '0;
      pending_switch     <= '0;
      pending_live       <= '0;
      pending_late       <= 1'b0;
      pending_boundaries <= '0;
    end else begin
      if (flush || done_everywhere || supersede) begin
        pending      <= 1'b0;
        pending_live <= '0;
      end else if (seq_ws_set_valid && (set_switch != '0)) begin
        pending         <= 1'b1;
        pending_go_live <= set_go_live;
        pending_late    <= !set_lateness[ABS_SLOT_W-1];
        pending_switch  <= set_switch;
        pending_live    <= '0;
      end else begin
        pending_live <= pending_live | due;
      end

      if (!pend_valid) begin
        pending_boundaries <= '0;
      end else if (boundary[LEAD]) begin
        pending_boundaries <= pending_boundaries + 4'd1;
      end
    end
  end

  a_write_not_pending :
  assert property (sel_ws_wr_valid |-> !(pending && pending_switch[sel_ws_wr_subband]));

  a_pending_matches :
  assert property ((pending == pend_valid) && (!pending || (pending_switch == pend_mask)));

  // BOUNDED WAIT
  a_release_frees :
  assert property (due == '0 && (switch_open & ~release_now) == '0 && !pending && !seq_ws_set_valid |=>
      ws_seq_bank_free == '1);

  a_pending_bound :
  assert property (pending_boundaries <= 4'(D_MAX));

  a_pointers_agree :
  assert property (!pending |-> active[0] == active[LEAD]);

  // SUPERSEDE AND RETIRE
  a_superseded_when_due :
  assert property (ws_ctl_superseded == $past(supersede));

  a_supersede_counted_as_deadline :
  assert property (ws_ctl_superseded |-> ws_ctl_alarm.deadline);

  a_retire :
  assert property (ctl_all_ant_change |=> loaded == '0);

endmodule

bind cm_weight_store cm_weight_store_sva #(
    .TRX_EN(TRX_EN)
) u_cm_weight_store_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_all_enable      (ctl_all_enable),
    .ctl_all_soft_reset  (ctl_all_soft_reset),
    .sel_ws_wr_valid     (sel_ws_wr_valid),
    .sel_ws_wr_subband   (sel_ws_wr_subband),
    .sel_ws_wr_bank      (sel_ws_wr_bank),
    .mac_ws_rd_valid     (mac_ws_rd_valid),
    .mac_ws_rd_abs_slot  (mac_ws_rd_abs_slot),
    .mac_ws_rd_dir       (mac_ws_rd_dir),
    .mac_ws_ul_idle      (mac_ws_ul_idle),
    .mac_ws_dl_idle      (mac_ws_dl_idle),
    .tim_ws_ul_slot_valid(tim_ws_ul_slot_valid),
    .tim_ws_ul_abs_slot  (tim_ws_ul_abs_slot),
    .tim_ws_dl_slot_start(tim_ws_dl_slot_start),
    .tim_ws_dl_abs_slot  (tim_ws_dl_abs_slot),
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
    .seq_ws_bank_wait    (seq_ws_bank_wait),
    .ctl_all_ant_change  (ctl_all_ant_change),
    .ws_ctl_superseded   (ws_ctl_superseded),
    .ws_ctl_alarm        (ws_ctl_alarm),
    .loaded              (loaded)
);
