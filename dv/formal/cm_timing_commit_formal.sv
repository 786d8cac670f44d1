// Proof harness for the shadow commit of the timing unit.
module cm_timing_commit_formal
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input logic                                                                clk,
    input logic                                                                ctl_all_enable,
    input cm_static_cfg_t                                                      ctl_all_static,
    input logic                                                                frame_pulse,
    input logic           [                   11:0]                            ctl_tim_pulse_window,
    input cm_epoch_cfg_t                                                       ctl_tim_epoch_cfg,
    input logic           [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table,
    input logic                                                                ctl_tim_commit_req
);

  localparam int unsigned GAP_W = 4;
  localparam logic [GAP_W-1:0] COMMIT_GAP = GAP_W'(8);

  typedef logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] sym_table_t;

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  logic                       commit_done;
  logic                       restart;
  logic                       ul_slot_start;
  logic                       dl_slot_start;
  logic      [ABS_SLOT_W-1:0] ul_abs;
  logic      [ABS_SLOT_W-1:0] dl_abs;
  cm_epoch_t                  epoch_cur;
  cm_epoch_t                  epoch_next;

  cm_timing #(
      .TRX_EN(TRX_EN)
  ) u_timing (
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
      .tim_seq_restart      (restart),
      .tim_ctl_ul_valid     (),
      .tim_ctl_ul_slot      (),
      .tim_ctl_ul_symbol    (),
      .tim_ctl_ul_frame     (),
      .tim_ctl_ul_abs_slot  (),
      .tim_ctl_dl_abs_slot  (),
      .tim_ctl_alarm        (),
      .tim_ctl_quiet        ()
  );

  // LEGAL INPUTS
  // Static settings change only while the block is disabled.
  cm_static_cfg_t static_d1;
  logic           enable_d1;

  always_ff @(posedge clk) begin
    static_d1 <= ctl_all_static;
    enable_d1 <= ctl_all_enable;
  end

  always_comb begin
    if (!init && enable_d1 && ctl_all_enable) assume (ctl_all_static == static_d1);
  end

  // BOUNDARY PIPELINE
  // The commit is decided in the cycle of the internal boundary flag, two cycles ahead of the
  // published pulse, and a flag of a disabled cycle is never published. The first properties tie the
  // two, so the rest may use the flag.
  logic                  lead_start;
  logic [ABS_SLOT_W-1:0] lead_abs;
  logic                  lead_pulse;
  logic [ABS_SLOT_W-1:0] lead_pulse_abs;
  logic [           2:0] history_valid = '0;
  logic                  start_d1;
  logic                  start_d2;
  logic [ABS_SLOT_W-1:0] abs_d1;
  logic [ABS_SLOT_W-1:0] abs_d2;

  assign lead_start     = u_timing.lead_start;
  assign lead_abs       = u_timing.lead_abs;
  assign lead_pulse     = TRX_EN ? dl_slot_start : ul_slot_start;
  assign lead_pulse_abs = TRX_EN ? dl_abs : ul_abs;

  always_ff @(posedge clk) begin
    if (init) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[1:0], 1'b1};
    end
    start_d1 <= lead_start && ctl_all_enable;
    start_d2 <= start_d1;
    abs_d1   <= lead_abs;
    abs_d2   <= abs_d1;
  end

  always_comb begin
    if (history_valid[2]) begin
      a_pulse_follows_flag : assert (lead_pulse == start_d2);
      if (lead_pulse) a_pulse_abs : assert (lead_pulse_abs == abs_d2);
    end
  end

  // HISTORY OF ONE CYCLE
  logic                           request_d1;
  logic                           eligible_d1;
  logic                           take_d1;
  cm_epoch_cfg_t                  shadow_d1;
  sym_table_t                     table_in_d1;
  logic          [ABS_SLOT_W-1:0] lead_abs_d1;
  cm_epoch_t                      cur_d1;
  cm_epoch_t                      next_d1;
  sym_table_t                     table_cur_d1;
  sym_table_t                     table_next_d1;
  logic                           done_d1;

  // REFERENCE COMMIT GAP
  // Counted leading boundaries since the last commit, saturating at the required gap.
  logic          [     GAP_W-1:0] gap;
  logic                           eligible;
  logic                           take;

  assign eligible = ctl_all_enable && lead_start && (gap >= COMMIT_GAP - GAP_W'(1));
  assign take     = eligible && ctl_tim_commit_req;

  always_ff @(posedge clk) begin
    if (init || !ctl_all_enable) begin
      gap <= COMMIT_GAP;
    end else if (take) begin
      gap <= '0;
    end else if (lead_start && (gap < COMMIT_GAP)) begin
      gap <= gap + GAP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    request_d1    <= ctl_tim_commit_req;
    eligible_d1   <= eligible;
    take_d1       <= take;
    shadow_d1     <= ctl_tim_epoch_cfg;
    table_in_d1   <= ctl_tim_sym_table;
    lead_abs_d1   <= lead_abs;
    cur_d1        <= epoch_cur;
    next_d1       <= epoch_next;
    table_cur_d1  <= u_timing.table_cur;
    table_next_d1 <= u_timing.table_next;
    done_d1       <= commit_done;
  end

  // PROPERTIES
  always_comb begin
    if (history_valid[1]) begin
      // a taken request copies every shadow value at once
      if (take_d1) begin
        a_take_next :
        assert ((epoch_next.cfg == shadow_d1) && (epoch_next.first_slot == lead_abs_d1));
        a_take_cur : assert (epoch_cur == next_d1);
        a_take_table_next : assert (u_timing.table_next == table_in_d1);
        a_take_table_cur : assert (u_timing.table_cur == table_next_d1);
      end

      // the eighth boundary without a request retires the old epoch
      if (eligible_d1 && !take_d1) begin
        a_retire_cur : assert ((epoch_cur == next_d1) && (u_timing.table_cur == table_next_d1));
        a_retire_next : assert ((epoch_next == next_d1) && (u_timing.table_next == table_next_d1));
      end

      // no other enabled cycle changes an epoch
      if (enable_d1 && !eligible_d1) begin
        a_hold_cur : assert ((epoch_cur == cur_d1) && (u_timing.table_cur == table_cur_d1));
        a_hold_next : assert ((epoch_next == next_d1) && (u_timing.table_next == table_next_d1));
      end

      // the request clears exactly at a taken boundary
      if (enable_d1) begin
        a_done_on_take : assert (commit_done == take_d1);
      end

      // while disabled both epochs follow the shadow registers
      if (!enable_d1) begin
        a_disabled_cur :
        assert ((epoch_cur.cfg == shadow_d1) && (epoch_cur.first_slot == '0) &&
                                 (u_timing.table_cur == table_in_d1));
        a_disabled_next :
        assert ((epoch_next.cfg == shadow_d1) && (epoch_next.first_slot == '0) &&
                                  (u_timing.table_next == table_in_d1));
        a_disabled_done : assert (!request_d1 || commit_done || done_d1);
      end

      a_done_needs_request : assert (!commit_done || request_d1);

      // a restart is given exactly for a completed request whose shadow asks for it, taken at a
      // boundary or completed while disabled
      a_restart_on_take : assert (restart == (commit_done && shadow_d1.restart));

      // lemma: the reference gap is the unit's own age counter
      a_age_range : assert (u_timing.commit_age <= COMMIT_GAP);
      a_gap_lemma : assert (gap == u_timing.commit_age);
    end
  end

endmodule
