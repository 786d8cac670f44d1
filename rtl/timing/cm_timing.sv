// Frame, slot and symbol timing, configuration epochs and the symbol-type lookup.
module cm_timing
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_enable,
    input cm_static_cfg_t ctl_all_static,
    input logic frame_pulse,
    // shadow configuration and commit
    input logic [11:0] ctl_tim_pulse_window,
    input cm_epoch_cfg_t ctl_tim_epoch_cfg,
    input logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table,
    input logic ctl_tim_commit_req,
    output logic tim_ctl_commit_done,
    // published UL position
    output logic tim_ing_ul_valid,
    output logic tim_ing_ul_sym_start,
    output logic [SLOT_W-1:0] tim_ing_ul_slot,
    output logic [SYMBOL_W-1:0] tim_ing_ul_symbol,
    output logic [ABS_SLOT_W-1:0] tim_ing_ul_abs_slot,
    output cm_sym_type_e tim_ing_ul_sym_type,
    // published DL position, zero in UL builds
    output logic tim_ing_dl_valid,
    output logic tim_ing_dl_sym_start,
    output logic [SLOT_W-1:0] tim_ing_dl_slot,
    output logic [SYMBOL_W-1:0] tim_ing_dl_symbol,
    output logic [ABS_SLOT_W-1:0] tim_ing_dl_abs_slot,
    output cm_sym_type_e tim_ing_dl_sym_type,
    output logic tim_ing_dl_hold,
    // slot boundaries
    output logic tim_ws_ul_slot_start,
    output logic [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    output logic tim_ws_dl_slot_start,
    output logic [ABS_SLOT_W-1:0] tim_ws_dl_abs_slot,
    output logic tim_all_realign,
    // epochs
    output cm_epoch_t tim_all_ul_epoch_cur,
    output cm_epoch_t tim_all_ul_epoch_next,
    output logic tim_ws_epoch_commit,
    output logic tim_ws_epoch_retire,
    output logic tim_seq_restart,
    // status for the register file
    output logic tim_ctl_ul_valid,
    output logic [SLOT_W-1:0] tim_ctl_ul_slot,
    output logic [SYMBOL_W-1:0] tim_ctl_ul_symbol,
    output logic [9:0] tim_ctl_ul_frame,
    output logic [ABS_SLOT_W-1:0] tim_ctl_ul_abs_slot,
    output logic [ABS_SLOT_W-1:0] tim_ctl_dl_abs_slot,
    output cm_alarm_t tim_ctl_alarm,
    output logic tim_ctl_quiet
);

  localparam int unsigned CYCLE_W = 15;
  localparam int unsigned FRAME_W = 10;
  localparam int unsigned AGE_W = 4;
  localparam logic [AGE_W-1:0] COMMIT_GAP = AGE_W'(8);  // leading boundaries between commits
  localparam logic [SYMBOL_W-1:0] LAST_SYMBOL = SYMBOL_W'(SYMBOLS_PER_SLOT - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT_30K = SLOT_W'(SLOTS_PER_FRAME_MAX - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT_15K = SLOT_W'(SLOTS_PER_FRAME_MAX / 2 - 1);
  localparam logic [CYCLE_W-1:0] LONG_EXTRA = CYCLE_W'(SYM_LONG_30K - SYM_NORMAL_30K);

  typedef logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] sym_table_t;

  logic               scs30;
  logic [ SLOT_W-1:0] last_slot;
  logic [CYCLE_W-1:0] normal_length;
  logic               unused_static;

  assign scs30         = ctl_all_static.scs30;
  assign last_slot     = scs30 ? LAST_SLOT_30K : LAST_SLOT_15K;
  assign normal_length = scs30 ? CYCLE_W'(SYM_NORMAL_30K) : CYCLE_W'(SYM_NORMAL_15K);
  assign unused_static = ^{ctl_all_static.ant64, ctl_all_static.n_prb};

  // ---------------------------------------------------------------------------
  // FRAME PULSE OFFSET
  // ---------------------------------------------------------------------------
  logic        pulse_s1;
  logic        offset_armed;
  logic [15:0] offset_remaining;
  logic        frame_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_s1 <= 1'b0;
    end else begin
      pulse_s1 <= frame_pulse && ctl_all_enable;
    end
  end

  assign frame_event = offset_armed && (offset_remaining == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_armed     <= 1'b0;
      offset_remaining <= '0;
    end else if (!ctl_all_enable) begin
      offset_armed     <= 1'b0;
      offset_remaining <= '0;
    end else if (pulse_s1) begin
      offset_armed     <= 1'b1;
      offset_remaining <= ctl_all_static.pulse_offset;
    end else if (offset_armed) begin
      offset_armed     <= !frame_event;
      offset_remaining <= offset_remaining - 16'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // UL TIMELINE
  // ---------------------------------------------------------------------------
  logic                  running;
  logic [   CYCLE_W-1:0] ul_cycle;
  logic [  SYMBOL_W-1:0] ul_symbol;
  logic [    SLOT_W-1:0] ul_slot;
  logic [ABS_SLOT_W-1:0] ul_abs;
  logic                  ul_symbol_end;
  logic                  ul_slot_end;
  logic [    SLOT_W-1:0] ul_wrap_slot;
  logic [ABS_SLOT_W-1:0] ul_wrap_abs;
  logic                  ul_frame_end;
  logic [   CYCLE_W-1:0] early_edge;
  logic                  window_late;
  logic                  window_early;
  logic                  event_first;
  logic                  event_late;
  logic                  event_early;
  logic                  ul_load;
  logic [ABS_SLOT_W-1:0] ul_load_abs;
  logic                  ul_natural_slot;
  logic                  missing_check;
  logic                  pulse_seen;
  logic [   FRAME_W-1:0] ul_frame;

  cm_timing_line #(
      .CYCLE_W(CYCLE_W)
  ) u_ul_line (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_clear      (!ctl_all_enable),
      .line_run        (running),
      .line_scs30      (scs30),
      .line_load       (ul_load),
      .line_load_cycle ('0),
      .line_load_symbol('0),
      .line_load_slot  ('0),
      .line_load_abs   (ul_load_abs),
      .line_wrap_slot  (ul_wrap_slot),
      .line_wrap_abs   (ul_wrap_abs),
      .line_cycle      (ul_cycle),
      .line_symbol     (ul_symbol),
      .line_slot       (ul_slot),
      .line_abs        (ul_abs),
      .line_symbol_end (ul_symbol_end),
      .line_slot_end   (ul_slot_end)
  );

  assign ul_wrap_slot = (ul_slot == last_slot) ? '0 : ul_slot + SLOT_W'(1);
  assign ul_wrap_abs  = ul_abs + ABS_SLOT_W'(1);
  assign ul_frame_end = ul_slot_end && (ul_slot == last_slot);

  // Pulse classification on the counter state one cycle ahead of the requested frame start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_edge <= '0;
    end else begin
      early_edge <= normal_length - CYCLE_W'(1) - CYCLE_W'(ctl_tim_pulse_window);
    end
  end

  assign window_late = (ul_slot == '0) && (ul_symbol == '0) &&
      (ul_cycle < CYCLE_W'(ctl_tim_pulse_window));
  assign window_early = (ul_slot == last_slot) && (ul_symbol == LAST_SYMBOL) &&
      (ul_cycle >= early_edge);
  assign event_first = frame_event && !running;
  assign event_late = frame_event && running && !window_late && !window_early && (ul_slot == '0);
  assign event_early = frame_event && running && !window_late && !window_early && (ul_slot != '0);
  assign ul_load = event_first || event_late || event_early;
  assign ul_load_abs = event_early ? ul_wrap_abs : ul_abs;
  assign ul_natural_slot = ul_slot_end && !ul_load;
  assign missing_check = ul_natural_slot && (ul_slot == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      pulse_seen <= 1'b0;
      ul_frame   <= '0;
    end else if (!ctl_all_enable) begin
      running    <= 1'b0;
      pulse_seen <= 1'b0;
      ul_frame   <= '0;
    end else begin
      running <= running || frame_event;
      if (missing_check) begin
        pulse_seen <= 1'b0;
      end else if (frame_event) begin
        pulse_seen <= 1'b1;
      end
      if (event_early || (ul_frame_end && !ul_load)) begin
        ul_frame <= ul_frame + FRAME_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DL TIMELINE
  // ---------------------------------------------------------------------------
  logic [   CYCLE_W-1:0] dl_cycle;
  logic [  SYMBOL_W-1:0] dl_symbol;
  logic [    SLOT_W-1:0] dl_slot;
  logic [ABS_SLOT_W-1:0] dl_abs;
  logic                  dl_slot_end;
  logic                  dl_slot_start;
  logic                  dl_symbol_end;
  logic [   CYCLE_W-1:0] dl_load_cycle;
  logic                  unused_dl_cycle;

  assign unused_dl_cycle = ^{dl_cycle, dl_slot_end};

  if (TRX_EN) begin : g_dl
    logic [SYMBOL_W-1:0] dl_load_symbol;
    logic [         3:0] advance;

    // Position dl_advance normal symbols into slot 0
    assign advance = ctl_all_static.dl_advance;

    always_comb begin
      if (advance == 4'd0) begin
        dl_load_symbol = '0;
        dl_load_cycle  = '0;
      end else if (advance == 4'd1) begin
        dl_load_symbol = '0;
        dl_load_cycle  = normal_length;
      end else begin
        dl_load_symbol = SYMBOL_W'(advance - 4'd1);
        dl_load_cycle  = normal_length - LONG_EXTRA;
      end
    end

    cm_timing_line #(
        .CYCLE_W(CYCLE_W)
    ) u_dl_line (
        .clk             (clk),
        .rst_n           (rst_n),
        .line_clear      (!ctl_all_enable),
        .line_run        (running),
        .line_scs30      (scs30),
        .line_load       (ul_load),
        .line_load_cycle (dl_load_cycle),
        .line_load_symbol(dl_load_symbol),
        .line_load_slot  ('0),
        .line_load_abs   (ul_load_abs),
        .line_wrap_slot  (ul_wrap_slot),
        .line_wrap_abs   (ul_wrap_abs),
        .line_cycle      (dl_cycle),
        .line_symbol     (dl_symbol),
        .line_slot       (dl_slot),
        .line_abs        (dl_abs),
        .line_symbol_end (dl_symbol_end),
        .line_slot_end   (dl_slot_end)
    );

    assign dl_slot_start = event_first || (ul_load && (ul_load_abs != dl_abs)) ||
        (dl_slot_end && !ul_load);
  end else begin : g_no_dl
    assign dl_cycle      = '0;
    assign dl_symbol     = '0;
    assign dl_slot       = '0;
    assign dl_abs        = '0;
    assign dl_slot_end   = 1'b0;
    assign dl_slot_start = 1'b0;
    assign dl_symbol_end = 1'b0;
    assign dl_load_cycle = '0;
  end

  // ---------------------------------------------------------------------------
  // STAGE 0 EVENT FLAGS
  // ---------------------------------------------------------------------------
  // These are registered beside the counters, so they mark the first cycle of the new state.
  logic ul_sym_start_s0;
  logic ul_slot_start_s0;
  logic dl_sym_start_s0;
  logic dl_slot_start_s0;
  logic realign_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_sym_start_s0  <= 1'b0;
      ul_slot_start_s0 <= 1'b0;
      dl_sym_start_s0  <= 1'b0;
      dl_slot_start_s0 <= 1'b0;
      realign_s0       <= 1'b0;
    end else begin
      ul_sym_start_s0 <= ctl_all_enable && (ul_load || ul_symbol_end);
      ul_slot_start_s0 <= ctl_all_enable && (event_first || event_early || ul_natural_slot);
      dl_sym_start_s0  <= TRX_EN && ctl_all_enable &&
          (ul_load ? (dl_load_cycle == '0) : dl_symbol_end);
      dl_slot_start_s0 <= ctl_all_enable && dl_slot_start;
      realign_s0 <= ctl_all_enable && (event_late || event_early);
    end
  end

  // ---------------------------------------------------------------------------
  // ALARMS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ctl_alarm <= '0;
    end else begin
      tim_ctl_alarm               <= '0;
      tim_ctl_alarm.pulse_early   <= ctl_all_enable && event_early;
      tim_ctl_alarm.pulse_late    <= ctl_all_enable && event_late;
      tim_ctl_alarm.pulse_missing <= ctl_all_enable && missing_check && !pulse_seen;
    end
  end

  assign tim_ctl_quiet = 1'b1;

  // ---------------------------------------------------------------------------
  // STAGE 1: EPOCH COMMIT
  // ---------------------------------------------------------------------------
  logic                        lead_start;
  logic       [ABS_SLOT_W-1:0] lead_abs;
  logic       [     AGE_W-1:0] commit_age;
  logic       [     AGE_W-1:0] age_plus;
  logic                        commit_take;
  logic                        epoch_retire;
  cm_epoch_t                   epoch_cur;
  cm_epoch_t                   epoch_next;
  sym_table_t                  table_cur;
  sym_table_t                  table_next;
  logic                        commit_complete;
  logic                        commit_done;

  assign lead_start = TRX_EN ? dl_slot_start_s0 : ul_slot_start_s0;
  assign lead_abs = TRX_EN ? dl_abs : ul_abs;
  assign age_plus = (commit_age >= COMMIT_GAP - AGE_W'(1)) ? COMMIT_GAP : commit_age + AGE_W'(1);
  assign commit_take = lead_start && ctl_tim_commit_req && (age_plus == COMMIT_GAP);
  assign epoch_retire = lead_start && (age_plus == COMMIT_GAP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age <= COMMIT_GAP;
    end else if (!ctl_all_enable) begin
      commit_age <= COMMIT_GAP;
    end else if (commit_take) begin
      commit_age <= '0;
    end else if (lead_start) begin
      commit_age <= age_plus;
    end
  end

  // Epoch and table registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cur  <= '0;
      epoch_next <= '0;
      table_cur  <= '0;
      table_next <= '0;
    end else if (!ctl_all_enable) begin
      epoch_cur  <= '{cfg: ctl_tim_epoch_cfg, first_slot: '0};
      epoch_next <= '{cfg: ctl_tim_epoch_cfg, first_slot: '0};
      table_cur  <= ctl_tim_sym_table;
      table_next <= ctl_tim_sym_table;
    end else if (commit_take) begin
      epoch_cur  <= epoch_next;
      epoch_next <= '{cfg: ctl_tim_epoch_cfg, first_slot: lead_abs};
      table_cur  <= table_next;
      table_next <= ctl_tim_sym_table;
    end else if (epoch_retire) begin
      epoch_cur <= epoch_next;
      table_cur <= table_next;
    end
  end

  // A request completes at once while disabled
  assign commit_complete = ctl_all_enable ? commit_take : ctl_tim_commit_req && !commit_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
    end else begin
      commit_done <= commit_complete;
    end
  end

  // Registered beside the epochs, so each pulse marks the first cycle that shows the change. The restart
  // also follows a commit completed while disabled, because V valid does not depend on the timeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ws_epoch_commit <= 1'b0;
      tim_ws_epoch_retire <= 1'b0;
      tim_seq_restart     <= 1'b0;
    end else begin
      tim_ws_epoch_commit <= ctl_all_enable && commit_take;
      tim_ws_epoch_retire <= ctl_all_enable && epoch_retire && !commit_take;
      tim_seq_restart     <= commit_complete && ctl_tim_epoch_cfg.restart;
    end
  end

  assign tim_ctl_commit_done   = commit_done;
  assign tim_all_ul_epoch_cur  = epoch_cur;
  assign tim_all_ul_epoch_next = epoch_next;

  // ---------------------------------------------------------------------------
  // STAGE 1 POSITION
  // ---------------------------------------------------------------------------
  logic                  ul_valid_s1;
  logic                  ul_sym_start_s1;
  logic                  ul_slot_start_s1;
  logic [    SLOT_W-1:0] ul_slot_s1;
  logic [  SYMBOL_W-1:0] ul_symbol_s1;
  logic [ABS_SLOT_W-1:0] ul_abs_s1;
  logic [   FRAME_W-1:0] ul_frame_s1;
  logic                  realign_s1;
  logic                  dl_valid_s1;
  logic                  dl_sym_start_s1;
  logic                  dl_slot_start_s1;
  logic [    SLOT_W-1:0] dl_slot_s1;
  logic [  SYMBOL_W-1:0] dl_symbol_s1;
  logic [ABS_SLOT_W-1:0] dl_abs_s1;
  logic                  hold_near_s1;
  logic                  hold_commit_s1;
  logic                  hold_pulse_s1;
  logic [    SLOT_W-1:0] coming_slot_s1;
  logic [  SYMBOL_W-1:0] coming_symbol_s1;
  logic [ABS_SLOT_W-1:0] coming_abs_s1;

  // UL symbol that follows the counters, for the DL hold lead
  logic                  ul_long_symbol;
  logic [   CYCLE_W-1:0] hold_edge;
  logic                  ul_last_symbol;
  logic                  commit_ahead;  // a commit can still be taken at the coming UL boundary

  assign ul_long_symbol = (ul_symbol == '0) || (!scs30 && (ul_symbol == SYMBOL_W'(SYMBOLS_PER_SLOT / 2)));
  assign hold_edge = normal_length - CYCLE_W'(DL_HOLD_LEAD) + (ul_long_symbol ? LONG_EXTRA : '0);
  assign ul_last_symbol = (ul_symbol == LAST_SYMBOL);
  assign commit_ahead = ul_last_symbol && (ctl_all_static.dl_advance == '0) && (age_plus == COMMIT_GAP);

  // A commit at the coming boundary (only with dl_advance 0) or a pending realignment can make the
  // next symbol a sounding one after its lead has begun. Hold through those leads whatever the type.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_near_s1     <= 1'b0;
      hold_commit_s1   <= 1'b0;
      hold_pulse_s1    <= 1'b0;
      coming_slot_s1   <= '0;
      coming_symbol_s1 <= '0;
      coming_abs_s1    <= '0;
    end else if (TRX_EN) begin
      hold_near_s1     <= ul_cycle >= hold_edge;
      hold_commit_s1   <= ul_cycle >= hold_edge && commit_ahead;
      hold_pulse_s1    <= offset_armed && offset_remaining < 16'(DL_HOLD_LEAD);
      coming_slot_s1   <= ul_last_symbol ? ul_wrap_slot : ul_slot;
      coming_symbol_s1 <= ul_last_symbol ? '0 : ul_symbol + SYMBOL_W'(1);
      coming_abs_s1    <= ul_last_symbol ? ul_wrap_abs : ul_abs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_valid_s1      <= 1'b0;
      ul_sym_start_s1  <= 1'b0;
      ul_slot_start_s1 <= 1'b0;
      ul_slot_s1       <= '0;
      ul_symbol_s1     <= '0;
      ul_abs_s1        <= '0;
      ul_frame_s1      <= '0;
      realign_s1       <= 1'b0;
      dl_valid_s1      <= 1'b0;
      dl_sym_start_s1  <= 1'b0;
      dl_slot_start_s1 <= 1'b0;
      dl_slot_s1       <= '0;
      dl_symbol_s1     <= '0;
      dl_abs_s1        <= '0;
    end else if (!ctl_all_enable) begin
      // Load the idle position in the first disabled cycle, because the counters and the stage 0 flags
      // still show the last enabled one. An event of that cycle would otherwise be published after the
      // valid flag has fallen.
      ul_valid_s1      <= 1'b0;
      ul_sym_start_s1  <= 1'b0;
      ul_slot_start_s1 <= 1'b0;
      ul_slot_s1       <= '0;
      ul_symbol_s1     <= '0;
      ul_abs_s1        <= '0;
      ul_frame_s1      <= '0;
      realign_s1       <= 1'b0;
      dl_valid_s1      <= 1'b0;
      dl_sym_start_s1  <= 1'b0;
      dl_slot_start_s1 <= 1'b0;
      dl_slot_s1       <= '0;
      dl_symbol_s1     <= '0;
      dl_abs_s1        <= '0;
    end else begin
      ul_valid_s1      <= running;
      ul_sym_start_s1  <= ul_sym_start_s0;
      ul_slot_start_s1 <= ul_slot_start_s0;
      ul_slot_s1       <= ul_slot;
      ul_symbol_s1     <= ul_symbol;
      ul_abs_s1        <= ul_abs;
      ul_frame_s1      <= ul_frame;
      realign_s1       <= realign_s0;
      dl_valid_s1      <= TRX_EN && running;
      dl_sym_start_s1  <= dl_sym_start_s0;
      dl_slot_start_s1 <= dl_slot_start_s0;
      dl_slot_s1       <= dl_slot;
      dl_symbol_s1     <= dl_symbol;
      dl_abs_s1        <= dl_abs;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: SYMBOL-TYPE LOOKUP AND PUBLISHED POSITION
  // ---------------------------------------------------------------------------
  logic [ABS_SLOT_W-1:0] ul_epoch_distance;
  logic [ABS_SLOT_W-1:0] dl_epoch_distance;
  logic [ABS_SLOT_W-1:0] coming_epoch_distance;
  logic [           1:0] ul_type_s1;
  logic [           1:0] dl_type_s1;
  logic [           1:0] coming_type_s1;

  assign ul_epoch_distance = ul_abs_s1 - epoch_next.first_slot;
  assign dl_epoch_distance = dl_abs_s1 - epoch_next.first_slot;
  assign coming_epoch_distance = coming_abs_s1 - epoch_next.first_slot;

  // Select by comparison, so an index past the table reads idle
  always_comb begin
    ul_type_s1 = '0;
    dl_type_s1 = '0;
    coming_type_s1 = '0;
    for (int slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) begin
      for (int symbol = 0; symbol < SYMBOLS_PER_SLOT; symbol++) begin
        if (TRX_EN && (coming_slot_s1 == SLOT_W'(slot)) && (coming_symbol_s1 == SYMBOL_W'(symbol))) begin
          coming_type_s1 = coming_epoch_distance[ABS_SLOT_W-1] ? table_cur[slot][symbol] :
              table_next[slot][symbol];
        end
        if ((ul_slot_s1 == SLOT_W'(slot)) && (ul_symbol_s1 == SYMBOL_W'(symbol))) begin
          ul_type_s1 = ul_epoch_distance[ABS_SLOT_W-1] ? table_cur[slot][symbol] :
              table_next[slot][symbol];
        end
        if ((dl_slot_s1 == SLOT_W'(slot)) && (dl_symbol_s1 == SYMBOL_W'(symbol))) begin
          dl_type_s1 = dl_epoch_distance[ABS_SLOT_W-1] ? table_cur[slot][symbol] :
              table_next[slot][symbol];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ing_ul_valid     <= 1'b0;
      tim_ing_ul_sym_start <= 1'b0;
      tim_ing_ul_slot      <= '0;
      tim_ing_ul_symbol    <= '0;
      tim_ing_ul_abs_slot  <= '0;
      tim_ing_ul_sym_type  <= SYM_IDLE;
      tim_ws_ul_slot_start <= 1'b0;
      tim_ctl_ul_frame     <= '0;
      tim_all_realign      <= 1'b0;
      tim_ing_dl_valid     <= 1'b0;
      tim_ing_dl_sym_start <= 1'b0;
      tim_ing_dl_slot      <= '0;
      tim_ing_dl_symbol    <= '0;
      tim_ing_dl_abs_slot  <= '0;
      tim_ing_dl_sym_type  <= SYM_IDLE;
      tim_ws_dl_slot_start <= 1'b0;
    end else begin
      tim_ing_ul_valid     <= ul_valid_s1;
      tim_ing_ul_sym_start <= ul_sym_start_s1;
      tim_ing_ul_slot      <= ul_slot_s1;
      tim_ing_ul_symbol    <= ul_symbol_s1;
      tim_ing_ul_abs_slot  <= ul_abs_s1;
      tim_ing_ul_sym_type  <= cm_sym_type_e'(ul_type_s1);
      tim_ws_ul_slot_start <= ul_slot_start_s1;
      tim_ctl_ul_frame     <= ul_frame_s1;
      tim_all_realign      <= realign_s1;
      tim_ing_dl_valid     <= dl_valid_s1;
      tim_ing_dl_sym_start <= dl_sym_start_s1;
      tim_ing_dl_slot      <= dl_slot_s1;
      tim_ing_dl_symbol    <= dl_symbol_s1;
      tim_ing_dl_abs_slot  <= dl_abs_s1;
      tim_ing_dl_sym_type  <= TRX_EN ? cm_sym_type_e'(dl_type_s1) : SYM_IDLE;
      tim_ws_dl_slot_start <= dl_slot_start_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // DL HOLD AROUND UL SOUNDING
  // ---------------------------------------------------------------------------
  localparam int unsigned TAIL_W = $clog2(DL_HOLD_TAIL + 1);

  logic              ul_sound_s1;
  logic              hold_lead_s1;
  logic [TAIL_W-1:0] hold_tail_left;

  assign ul_sound_s1 = ul_valid_s1 && (cm_sym_type_e'(ul_type_s1) == SYM_UL_SOUND);
  assign hold_lead_s1 = ul_valid_s1 && ((hold_near_s1 && (cm_sym_type_e'(coming_type_s1) == SYM_UL_SOUND)) ||
      hold_commit_s1 || hold_pulse_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tail_left <= '0;
    end else if (!ctl_all_enable) begin
      hold_tail_left <= '0;
    end else if (ul_sound_s1) begin
      hold_tail_left <= TAIL_W'(DL_HOLD_TAIL);
    end else if (hold_tail_left != '0) begin
      hold_tail_left <= hold_tail_left - TAIL_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ing_dl_hold <= 1'b0;
    end else begin
      tim_ing_dl_hold <= TRX_EN && (ul_sound_s1 || hold_lead_s1 || (hold_tail_left != '0));
    end
  end

  assign tim_ws_ul_abs_slot = tim_ing_ul_abs_slot;
  assign tim_ws_dl_abs_slot = tim_ing_dl_abs_slot;
  assign tim_ctl_ul_valid = tim_ing_ul_valid;
  assign tim_ctl_ul_slot = tim_ing_ul_slot;
  assign tim_ctl_ul_symbol = tim_ing_ul_symbol;
  assign tim_ctl_ul_abs_slot = tim_ing_ul_abs_slot;
  assign tim_ctl_dl_abs_slot = tim_ing_dl_abs_slot;

endmodule
