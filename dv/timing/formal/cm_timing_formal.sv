// Formal harness for the shadow commit of cm_timing.
module cm_timing_formal
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                ctl_all_enable,
    input cm_static_cfg_t                                                      ctl_all_static,
    input logic                                                                frame_pulse,
    input logic           [                   11:0]                            ctl_tim_pulse_window,
    input cm_epoch_cfg_t                                                       ctl_tim_epoch_cfg,
    input logic           [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table,
    input logic                                                                ctl_tim_commit_req
);

  logic                       commit_done;
  logic                       ul_slot_start;
  logic                       dl_slot_start;
  logic      [ABS_SLOT_W-1:0] ul_abs;
  logic      [ABS_SLOT_W-1:0] dl_abs;
  cm_epoch_t                  epoch_cur;
  cm_epoch_t                  epoch_next;

  cm_timing #(
      .TRX_EN(TRX_EN)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_static       (ctl_all_static),
      .frame_pulse          (frame_pulse),
      .ctl_tim_pulse_window (ctl_tim_pulse_window),
      .ctl_tim_epoch_cfg    (ctl_tim_epoch_cfg),
      .ctl_tim_sym_table    (ctl_tim_sym_table),
      .ctl_tim_commit_req   (ctl_tim_commit_req),
      .tim_ctl_commit_done  (commit_done),
      .tim_ing_ul_valid     (),
      .tim_ing_ul_sym_start (),
      .tim_ing_ul_slot      (),
      .tim_ing_ul_symbol    (),
      .tim_ing_ul_abs_slot  (),
      .tim_ing_ul_sym_type  (),
      .tim_ing_dl_valid     (),
      .tim_ing_dl_sym_start (),
      .tim_ing_dl_slot      (),
      .tim_ing_dl_symbol    (),
      .tim_ing_dl_abs_slot  (),
      .tim_ing_dl_sym_type  (),
      .tim_ws_ul_slot_start (ul_slot_start),
      .tim_ws_ul_abs_slot   (ul_abs),
      .tim_ws_dl_slot_start (dl_slot_start),
      .tim_ws_dl_abs_slot   (dl_abs),
      .tim_all_realign      (),
      .tim_all_ul_epoch_cur (epoch_cur),
      .tim_all_ul_epoch_next(epoch_next),
      .tim_ctl_ul_valid     (),
      .tim_ctl_ul_slot      (),
      .tim_ctl_ul_symbol    (),
      .tim_ctl_ul_frame     (),
      .tim_ctl_ul_abs_slot  (),
      .tim_ctl_dl_abs_slot  (),
      .tim_ctl_alarm        (),
      .tim_ctl_quiet        ()
  );

  // PAST VALUES
  logic          [           1:0] history;  // cycles of valid past values, saturating
  logic                           past_rst_n;
  logic                           past2_rst_n;
  logic                           past_enable;
  logic                           past2_enable;
  logic                           past_req;
  logic                           past_done;
  logic                           past2_done;
  logic          [ABS_SLOT_W-1:0] lead_abs;
  logic                           lead_start;
  cm_epoch_t                      past_cur;
  cm_epoch_t                      past_next;
  cm_epoch_cfg_t                  past_shadow;
  cm_epoch_cfg_t                  past2_shadow;

  assign lead_abs   = TRX_EN ? dl_abs : ul_abs;
  assign lead_start = TRX_EN ? dl_slot_start : ul_slot_start;

  initial history = 2'd0;

  always @(posedge clk) begin
    if (history != 2'd3) history <= history + 2'd1;
    past_rst_n   <= rst_n;
    past2_rst_n  <= past_rst_n;
    past_enable  <= ctl_all_enable;
    past2_enable <= past_enable;
    past_req     <= ctl_tim_commit_req;
    past_done    <= commit_done;
    past2_done   <= past_done;
    past_cur     <= epoch_cur;
    past_next    <= epoch_next;
    past_shadow  <= ctl_tim_epoch_cfg;
    past2_shadow <= past_shadow;
  end

  // COMMIT PROPERTIES
  always @(posedge clk) begin
    if ((history == 2'd3) && rst_n && past_rst_n && past2_rst_n) begin
      // the next epoch changes only with a commit while enabled
      if (ctl_all_enable && past_enable && (epoch_next != past_next)) begin
        assert (commit_done);
      end

      // a commit needs a request
      if (commit_done) begin
        assert (past_req);
      end

      // a commit moves next into cur and takes the shadow values whole
      if (commit_done && past_enable) begin
        assert (epoch_cur == past_next);
        assert (epoch_next.cfg == past_shadow);
      end

      // a commit lands on a leading slot boundary, and the new epoch starts with that slot
      if (past_done && past2_enable) begin
        assert (lead_start);
        assert (lead_abs == past_next.first_slot);
      end

      // while disabled both epochs follow the shadow registers
      if (!past_enable) begin
        assert (epoch_cur.cfg == past_shadow);
        assert (epoch_next.cfg == past_shadow);
        assert (epoch_next.first_slot == '0);
      end
    end
  end

endmodule
