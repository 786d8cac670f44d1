// Unit testbench for cm_timing against a closed-form model of the timelines.
module tb_timing;
  import cm_pkg::*;

  parameter bit TRX_EN = 1'b1;

  localparam int unsigned CYCLE_W = 15;
  localparam int PULSE_LATENCY = 5;
  localparam int COMMIT_GAP = 8;
  localparam int WINDOW = 64;

  typedef logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] sym_table_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;
  logic                  enable;
  cm_static_cfg_t        static_cfg;
  logic                  frame_pulse;
  logic           [11:0] pulse_window;
  cm_epoch_cfg_t         shadow_cfg;
  sym_table_t            shadow_table;
  logic                  commit_req;
  logic                  commit_done;

  logic ul_valid, ul_sym_start, dl_valid, dl_sym_start;
  logic [SLOT_W-1:0] ul_slot, dl_slot;
  logic [SYMBOL_W-1:0] ul_symbol, dl_symbol;
  logic [ABS_SLOT_W-1:0] ul_abs, dl_abs, ws_ul_abs, ws_dl_abs;
  cm_sym_type_e ul_type, dl_type;
  logic ws_ul_start, ws_dl_start, realign;
  cm_epoch_t epoch_cur, epoch_next;
  logic ctl_valid;
  logic [SLOT_W-1:0] ctl_slot;
  logic [SYMBOL_W-1:0] ctl_symbol;
  logic [9:0] ctl_frame;
  logic [ABS_SLOT_W-1:0] ctl_ul_abs, ctl_dl_abs;
  cm_alarm_t alarm;
  logic quiet;
  logic dl_hold;
  logic epoch_commit, epoch_retire;
  logic restart;

  cm_timing #(
      .TRX_EN(TRX_EN)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (enable),
      .ctl_all_static       (static_cfg),
      .frame_pulse          (frame_pulse),
      .ctl_tim_pulse_window (pulse_window),
      .ctl_tim_epoch_cfg    (shadow_cfg),
      .ctl_tim_sym_table    (shadow_table),
      .ctl_tim_commit_req   (commit_req),
      .tim_ctl_commit_done  (commit_done),
      .tim_ing_ul_valid     (ul_valid),
      .tim_ing_ul_sym_start (ul_sym_start),
      .tim_ing_ul_slot      (ul_slot),
      .tim_ing_ul_symbol    (ul_symbol),
      .tim_ing_ul_abs_slot  (ul_abs),
      .tim_ing_ul_sym_type  (ul_type),
      .tim_ing_dl_valid     (dl_valid),
      .tim_ing_dl_sym_start (dl_sym_start),
      .tim_ing_dl_slot      (dl_slot),
      .tim_ing_dl_symbol    (dl_symbol),
      .tim_ing_dl_abs_slot  (dl_abs),
      .tim_ing_dl_sym_type  (dl_type),
      .tim_ing_dl_hold      (dl_hold),
      .tim_ws_ul_slot_start (ws_ul_start),
      .tim_ws_ul_abs_slot   (ws_ul_abs),
      .tim_ws_dl_slot_start (ws_dl_start),
      .tim_ws_dl_abs_slot   (ws_dl_abs),
      .tim_all_realign      (realign),
      .tim_all_ul_epoch_cur (epoch_cur),
      .tim_all_ul_epoch_next(epoch_next),
      .tim_ws_epoch_commit  (epoch_commit),
      .tim_ws_epoch_retire  (epoch_retire),
      .tim_seq_restart      (restart),
      .tim_ctl_ul_valid     (ctl_valid),
      .tim_ctl_ul_slot      (ctl_slot),
      .tim_ctl_ul_symbol    (ctl_symbol),
      .tim_ctl_ul_frame     (ctl_frame),
      .tim_ctl_ul_abs_slot  (ctl_ul_abs),
      .tim_ctl_dl_abs_slot  (ctl_dl_abs),
      .tim_ctl_alarm        (alarm),
      .tim_ctl_quiet        (quiet)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // MODEL: AIR TIMING
  // ---------------------------------------------------------------------------
  typedef enum int {
    EV_FIRST,
    EV_EARLY,
    EV_LATE,
    EV_ON_TIME
  } event_kind_e;

  typedef struct {
    longint      start;        // published cycle the segment starts
    event_kind_e kind;
    longint      ul_base;      // cycle of frame offset 0
    int          ul_abs_base;
    int          frame_base;
    longint      dl_base;
    bit          scs30;
    int          advance;
  } segment_t;

  typedef struct {
    bit     valid;
    int     slot;
    int     symbol;
    longint in_symbol;
    longint in_slot;
    int     abs_slot;
    int     frame;
  } position_t;

  segment_t segments[$];
  longint disabled_from;  // first cycle the published position is idle again
  longint last_missing_check;
  longint pulse_starts[$];  // requested frame starts of every pulse
  longint pulse_cycles[$];  // cycle of every pulse, in the same order

  function automatic longint symbol_length(bit scs30, int symbol);
    bit long_symbol = (symbol == 0) || (!scs30 && symbol == 7);
    if (scs30) return long_symbol ? SYM_LONG_30K : SYM_NORMAL_30K;
    return long_symbol ? SYM_LONG_15K : SYM_NORMAL_15K;
  endfunction

  function automatic longint slot_length(bit scs30);
    return scs30 ? SLOT_30K : SLOT_15K;
  endfunction

  function automatic int slots_per_frame(bit scs30);
    return scs30 ? 20 : 10;
  endfunction

  function automatic position_t line_position(longint offset, bit scs30, int abs_base,
                                              int frame_base);
    position_t position;
    longint    frames;
    longint    in_frame;
    longint    rest;
    frames           = offset / FRAME_CYCLES;
    in_frame         = offset % FRAME_CYCLES;
    position.valid   = 1'b1;
    position.slot    = int'(in_frame / slot_length(scs30));
    position.in_slot = in_frame % slot_length(scs30);
    rest             = position.in_slot;
    position.symbol  = 0;
    while (rest >= symbol_length(
        scs30, position.symbol
    )) begin
      rest -= symbol_length(scs30, position.symbol);
      position.symbol++;
    end
    position.in_symbol = rest;
    position.abs_slot  = (abs_base + int'(frames) * slots_per_frame(scs30) + position.slot) % 65536;
    position.frame     = (frame_base + int'(frames)) % 1024;
    return position;
  endfunction

  function automatic int segment_at(longint cycle);
    if (disabled_from >= 0 && cycle >= disabled_from) return -1;
    for (int index = segments.size() - 1; index >= 0; index--) begin
      if (segments[index].start <= cycle) return index;
    end
    return -1;
  endfunction

  function automatic position_t ul_position(longint cycle);
    position_t position;
    int        index = segment_at(cycle);
    position.valid = 1'b0;
    if (index < 0) return position;
    return line_position(
        cycle - segments[index].ul_base,
        segments[index].scs30,
        segments[index].ul_abs_base,
        segments[index].frame_base
    );
  endfunction

  // Position a number of cycles ahead on the segment that runs now, blind to later pulses
  function automatic position_t ul_position_ahead(longint cycle, longint ahead);
    position_t position;
    int        index = segment_at(cycle);
    position.valid = 1'b0;
    if (index < 0) return position;
    return line_position(
        cycle + ahead - segments[index].ul_base,
        segments[index].scs30,
        segments[index].ul_abs_base,
        segments[index].frame_base
    );
  endfunction

  function automatic position_t dl_position(longint cycle);
    position_t position;
    int        index = segment_at(cycle);
    position.valid = 1'b0;
    if (index < 0 || !TRX_EN) return position;
    return line_position(
        cycle - segments[index].dl_base,
        segments[index].scs30,
        segments[index].ul_abs_base,
        segments[index].frame_base
    );
  endfunction

  // Boundaries as the specification counts them
  function automatic bit ul_boundary(longint cycle);
    int        index = segment_at(cycle);
    position_t position;
    if (index < 0) return 1'b0;
    if (segments[index].start == cycle) return segments[index].kind != EV_LATE;
    position = ul_position(cycle);
    return position.in_slot == 0;
  endfunction

  function automatic bit dl_boundary(longint cycle);
    int        index = segment_at(cycle);
    position_t position;
    position_t prior;
    if (index < 0 || !TRX_EN) return 1'b0;
    position = dl_position(cycle);
    if (segments[index].start == cycle) begin
      if (segments[index].kind == EV_FIRST) return 1'b1;
      prior = dl_position(cycle - 1);
      return !prior.valid || (prior.abs_slot != position.abs_slot);
    end
    return position.in_slot == 0;
  endfunction

  function automatic bit lead_boundary(longint cycle);
    return TRX_EN ? dl_boundary(cycle) : ul_boundary(cycle);
  endfunction

  function automatic int lead_abs(longint cycle);
    position_t position = TRX_EN ? dl_position(cycle) : ul_position(cycle);
    return position.abs_slot;
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL: EPOCHS
  // ---------------------------------------------------------------------------
  cm_epoch_t model_cur;
  cm_epoch_t model_next;
  sym_table_t model_table_cur;
  sym_table_t model_table_next;
  cm_epoch_t previous_cur;
  cm_epoch_t previous_next;
  sym_table_t previous_table_cur;
  sym_table_t previous_table_next;
  int model_age;
  int age_before;  // model_age before the last leading boundary was counted
  longint age_boundary;  // that boundary
  bit expect_done;
  bit expect_commit_pulse;
  bit expect_retire_pulse;
  bit expect_restart_pulse;
  longint commit_cycles[$];  // leading boundaries where a commit was taken
  int restart_pulses;  // with a commit taken while enabled
  int restart_disabled;  // with a request completed while disabled

  // ---------------------------------------------------------------------------
  // CONTROL REGISTER EMULATION
  // ---------------------------------------------------------------------------
  bit request_write;  // APB access phase writing COMMIT in this cycle
  bit shadow_write;
  cm_epoch_cfg_t shadow_write_cfg;
  sym_table_t shadow_write_table;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  longint cycle;
  int errors;
  int checked_boundaries;
  int checked_symbols;
  int alarm_count[3];
  int hold_cycles;
  int hold_windows;
  int retire_pulses;
  longint last_sound;  // last published UL sounding cycle
  longint last_invalid;  // last cycle with the published position invalid
  bit enable_prior;
  cm_alarm_t expected_alarm[longint];
  bit checking;
  longint window_from[$];  // hold windows that a directed case requires whole
  longint window_to[$];
  int window_cycles;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [1:0] model_type(position_t position, cm_epoch_t next,
                                            sym_table_t table_cur, sym_table_t table_next);
    logic [15:0] distance = 16'(position.abs_slot) - next.first_slot;
    return distance[15] ? table_cur[position.slot][position.symbol] :
        table_next[position.slot][position.symbol];
  endfunction

  task automatic check_line(string name, position_t position, bit boundary, logic valid,
                            logic sym_start, logic [SLOT_W-1:0] slot, logic [SYMBOL_W-1:0] symbol,
                            logic [ABS_SLOT_W-1:0] abs_slot, cm_sym_type_e sym_type, logic ws_start,
                            logic [ABS_SLOT_W-1:0] ws_abs);
    logic [1:0] expected_type;
    if (valid !== position.valid) begin
      fail($sformatf("%s valid %0b, expected %0b", name, valid, position.valid));
      return;
    end
    if (!position.valid) begin
      if (sym_start !== 1'b0 || ws_start !== 1'b0) fail($sformatf("%s pulse while idle", name));
      if (slot !== '0 || symbol !== '0 || abs_slot !== '0 || ws_abs !== '0) begin
        fail($sformatf("%s idle position %0d/%0d/%0d, expected the held counters", name, slot, symbol,
                       abs_slot));
      end
      return;
    end
    expected_type = model_type(position, previous_next, previous_table_cur, previous_table_next);
    if (slot !== SLOT_W'(position.slot) || symbol !== SYMBOL_W'(position.symbol) ||
        abs_slot !== ABS_SLOT_W'(position.abs_slot)) begin
      fail($sformatf(
           "%s position %0d/%0d/%0d, expected %0d/%0d/%0d",
           name,
           slot,
           symbol,
           abs_slot,
           position.slot,
           position.symbol,
           position.abs_slot
           ));
    end
    if (sym_start !== (position.in_symbol == 0)) begin
      fail($sformatf("%s sym_start %0b at offset %0d", name, sym_start, position.in_symbol));
    end
    if (ws_start !== boundary)
      fail($sformatf("%s slot_start %0b, expected %0b", name, ws_start, boundary));
    if (ws_abs !== abs_slot) fail($sformatf("%s boundary abs differs", name));
    if (sym_type !== cm_sym_type_e'(expected_type)) begin
      fail($sformatf("%s sym_type %0d, expected %0d", name, sym_type, expected_type));
    end
    if (boundary) checked_boundaries++;
    if (sym_start) checked_symbols++;
  endtask

  // Missing-pulse check points: natural boundaries out of slot 0
  function automatic bit missing_check_at(longint at);
    position_t now = ul_position(at);
    position_t prior = ul_position(at - 1);
    int index = segment_at(at);
    if (!now.valid || !prior.valid || index < 0) return 1'b0;
    if (segments[index].start == at) return 1'b0;
    return (now.slot == 1) && (prior.slot == 0) && (now.in_slot == 0);
  endfunction

  always @(posedge clk) begin
    position_t ul_expected;
    position_t dl_expected;
    cm_alarm_t expected;
    longint    at;
    bit        seen;

    if (checking) begin
      // published positions
      ul_expected = ul_position(cycle);
      dl_expected = dl_position(cycle);
      check_line("UL", ul_expected, ul_boundary(cycle), ul_valid, ul_sym_start, ul_slot, ul_symbol,
                 ul_abs, ul_type, ws_ul_start, ws_ul_abs);
      check_line("DL", dl_expected, dl_boundary(cycle), dl_valid, dl_sym_start, dl_slot, dl_symbol,
                 dl_abs, dl_type, ws_dl_start, ws_dl_abs);
      if (ctl_frame !== (ul_expected.valid ? 10'(ul_expected.frame) : 10'd0)) begin
        fail($sformatf("frame %0d, expected %0d", ctl_frame, ul_expected.valid ? ul_expected.frame : 0));
      end

      // events and the hold only with a valid position, read from the ports alone
      if (!ul_valid && (ul_sym_start || ws_ul_start || realign || dl_hold)) begin
        fail($sformatf("UL event while invalid: symbol %0b slot %0b realign %0b hold %0b", ul_sym_start,
                       ws_ul_start, realign, dl_hold));
      end
      if (!dl_valid && (dl_sym_start || ws_dl_start)) begin
        fail($sformatf("DL event while invalid: symbol %0b slot %0b", dl_sym_start, ws_dl_start));
      end
      if (ctl_valid !== ul_valid || ctl_slot !== ul_slot || ctl_symbol !== ul_symbol ||
          ctl_ul_abs !== ul_abs || ctl_dl_abs !== dl_abs) begin
        fail("status copy differs from published position");
      end
      if (realign !== (segment_at(
              cycle
          ) >= 0 && segments[segment_at(
              cycle
          )].start == cycle && segments[segment_at(
              cycle
          )].kind inside {EV_EARLY, EV_LATE})) begin
        fail("realign pulse");
      end

      // missing pulse: the check two cycles ahead
      at = cycle + 2;
      if (missing_check_at(at)) begin
        seen = 1'b0;
        foreach (pulse_starts[index]) begin
          if (pulse_starts[index] > last_missing_check && pulse_starts[index] < at) seen = 1'b1;
        end
        last_missing_check = at;
        if (!seen) begin
          expected = expected_alarm.exists(cycle) ? expected_alarm[cycle] : '0;
          expected.pulse_missing = 1'b1;
          expected_alarm[cycle] = expected;
        end
      end
      expected = expected_alarm.exists(cycle) ? expected_alarm[cycle] : '0;
      if (alarm !== expected) begin
        fail($sformatf("alarm %03x, expected %03x", alarm, expected));
      end
      if (alarm.pulse_early) alarm_count[0]++;
      if (alarm.pulse_late) alarm_count[1]++;
      if (alarm.pulse_missing) alarm_count[2]++;

      // epochs and commit
      if (epoch_cur !== model_cur || epoch_next !== model_next) begin
        fail($sformatf("epochs %h %h, expected %h %h", epoch_cur, epoch_next, model_cur, model_next
             ));
      end
      if (commit_done !== expect_done) fail($sformatf("commit_done %0b", commit_done));
      if (quiet !== 1'b1) fail("quiet low");
      if (epoch_commit !== expect_commit_pulse || epoch_retire !== expect_retire_pulse) begin
        fail($sformatf("epoch pulses commit %0b retire %0b, expected %0b %0b", epoch_commit,
                       epoch_retire, expect_commit_pulse, expect_retire_pulse));
      end
      if (epoch_retire) retire_pulses++;
      if (restart !== expect_restart_pulse) begin
        fail($sformatf("restart %0b, expected %0b", restart, expect_restart_pulse));
      end
      if (restart && epoch_commit) restart_pulses++;
      if (restart && !enable_prior) restart_disabled++;

      // DL hold: the published symbol, the one 128 cycles ahead, or a sounding one within 128 cycles back
      begin
        bit sound_now;
        bit sound_ahead;
        bit sound_back;
        bit expected_hold;
        bit commit_lead;
        bit pulse_lead;
        int age;
        position_t ahead;
        sound_now = ul_expected.valid && (model_type(
            ul_expected, previous_next, previous_table_cur, previous_table_next
        ) == SYM_UL_SOUND);
        ahead = ul_position_ahead(cycle, DL_HOLD_LEAD);
        sound_ahead = ul_expected.valid && ahead.valid && (model_type(
            ahead, previous_next, previous_table_cur, previous_table_next
        ) == SYM_UL_SOUND);
        sound_back = (cycle - last_sound >= 1) && (cycle - last_sound <= DL_HOLD_TAIL) &&
            (last_invalid < last_sound);

        // With dl_advance 0, the last 128 cycles of a slot whose end can still take a commit
        age = (age_boundary >= cycle) ? age_before : model_age;
        commit_lead = ul_expected.valid && ahead.valid && static_cfg.dl_advance == 0 &&
            ahead.abs_slot != ul_expected.abs_slot && age + 1 >= COMMIT_GAP;

        // The last 128 cycles before the frame start of a pending pulse, from 4 cycles after it
        pulse_lead = 1'b0;
        for (int index = pulse_cycles.size() - 1; index >= 0; index--) begin
          if (pulse_cycles[index] <= cycle - 4) begin
            pulse_lead = ul_expected.valid && cycle >= pulse_starts[index] - DL_HOLD_LEAD &&
                cycle < pulse_starts[index];
            break;
          end
        end

        expected_hold = TRX_EN && ul_expected.valid &&
            (sound_now || sound_ahead || sound_back || commit_lead || pulse_lead);
        if (dl_hold !== expected_hold) begin
          fail($sformatf("DL hold %0b, expected %0b (now %0b ahead %0b back %0b commit %0b pulse %0b)",
                         dl_hold, expected_hold, sound_now, sound_ahead, sound_back, commit_lead,
                         pulse_lead));
        end
        foreach (window_from[index]) begin
          if (cycle >= window_from[index] && cycle <= window_to[index]) begin
            window_cycles++;
            if (dl_hold !== 1'b1) begin
              fail($sformatf("DL hold low inside the window %0d to %0d", window_from[index],
                             window_to[index]));
            end
          end
        end
        if (dl_hold) hold_cycles++;
        if (dl_hold && !$past(dl_hold)) hold_windows++;
        if (sound_now) last_sound = cycle;
      end
    end
    if (!ul_position(cycle).valid) last_invalid = cycle;
    enable_prior = enable;

    // model for the next cycle
    previous_cur        = model_cur;
    previous_next       = model_next;
    previous_table_cur  = model_table_cur;
    previous_table_next = model_table_next;
    expect_done         = 1'b0;
    expect_commit_pulse = 1'b0;
    expect_retire_pulse = 1'b0;
    expect_restart_pulse = 1'b0;
    if (!enable) begin
      model_cur        = '{cfg: shadow_cfg, first_slot: '0};
      model_next       = '{cfg: shadow_cfg, first_slot: '0};
      model_table_cur  = shadow_table;
      model_table_next = shadow_table;
      model_age        = COMMIT_GAP;
      expect_done      = commit_req && !commit_done;
      expect_restart_pulse = expect_done && shadow_cfg.restart;
    end else if (lead_boundary(cycle + 2)) begin
      age_before = model_age;
      age_boundary = cycle + 2;
      model_age = (model_age + 1 > COMMIT_GAP) ? COMMIT_GAP : model_age + 1;
      if (model_age == COMMIT_GAP) begin
        model_cur       = model_next;
        model_table_cur = model_table_next;
        expect_retire_pulse = !commit_req;
        expect_commit_pulse = commit_req;
        expect_restart_pulse = commit_req && shadow_cfg.restart;
        if (commit_req) begin
          model_next       = '{cfg: shadow_cfg, first_slot: 16'(lead_abs(cycle + 2))};
          model_table_next = shadow_table;
          model_age        = 0;
          expect_done      = 1'b1;
          commit_cycles.push_back(cycle + 2);
        end
      end
    end
    cycle++;
  end

  // Control emulation: a write in an access phase is visible in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req <= 1'b0;
    end else if (request_write) begin
      commit_req <= 1'b1;
    end else if (commit_done) begin
      commit_req <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (shadow_write) begin
      shadow_cfg   <= shadow_write_cfg;
      shadow_table <= shadow_write_table;
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // Pulse in cycle t, classified by the specification's rule
  task automatic pulse_at(longint t);
    longint      start = t + longint'(static_cfg.pulse_offset) + PULSE_LATENCY;
    position_t   prior;
    int          index;
    event_kind_e kind;
    segment_t    segment;
    longint      nearest;
    longint      distance;
    position_t   at_start;
    cm_alarm_t   expected;

    wait_cycle(t);
    frame_pulse = 1'b1;
    @(negedge clk);
    frame_pulse = 1'b0;
    pulse_starts.push_back(start);
    pulse_cycles.push_back(t);

    prior = ul_position(start - 1);
    index = segment_at(start - 1);
    if (!prior.valid) begin
      kind = EV_FIRST;
    end else begin
      // nearest natural frame start of the running counters
      nearest  = start - 1 - ((start - 1 - segments[index].ul_base) % FRAME_CYCLES);
      distance = start - nearest;
      if (distance > FRAME_CYCLES / 2) distance = FRAME_CYCLES - distance;
      if (distance <= WINDOW) kind = EV_ON_TIME;
      else if (prior.slot == 0) kind = EV_LATE;
      else kind = EV_EARLY;
    end
    if (kind == EV_ON_TIME) begin
      $display("cycle %0d: pulse at %0d, kind %s, frame start %0d", cycle, t, kind.name(), start);
      return;
    end

    if (kind != EV_FIRST) begin
      expected = '0;
      expected.pulse_early = (kind == EV_EARLY);
      expected.pulse_late = (kind == EV_LATE);
      expected_alarm[start-2] = expected;
    end
    segment.start   = start;
    segment.kind    = kind;
    segment.ul_base = start;
    segment.scs30   = static_cfg.scs30;
    segment.advance = int'(static_cfg.dl_advance);
    segment.dl_base = start - longint'(segment.advance) * symbol_length(segment.scs30, 1);
    case (kind)
      EV_FIRST: begin
        segment.ul_abs_base = 0;
        segment.frame_base  = 0;
      end
      EV_EARLY: begin
        segment.ul_abs_base = (prior.abs_slot + 1) % 65536;
        segment.frame_base  = (prior.frame + 1) % 1024;
      end
      default: begin
        segment.ul_abs_base = prior.abs_slot;
        segment.frame_base  = prior.frame;
      end
    endcase
    segments.push_back(segment);
    at_start = ul_position(start);
    $display("cycle %0d: pulse at %0d, kind %s, frame start %0d, abs %0d", cycle, t, kind.name(),
             start, at_start.abs_slot);
  endtask

  // Next leading boundary at or after a cycle
  function automatic longint next_lead_boundary(longint from);
    longint probe = from;
    while (!lead_boundary(probe)) probe++;
    return probe;
  endfunction

  task automatic request_commit_at(longint access);
    wait_cycle(access);
    request_write = 1'b1;
    @(negedge clk);
    request_write = 1'b0;
  endtask

  task automatic shadow_write_at(longint access, cm_epoch_cfg_t cfg, sym_table_t table_value);
    wait_cycle(access);
    shadow_write       = 1'b1;
    shadow_write_cfg   = cfg;
    shadow_write_table = table_value;
    @(negedge clk);
    shadow_write = 1'b0;
  endtask

  function automatic sym_table_t random_table();
    sym_table_t value;
    for (int slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) begin
      for (int symbol = 0; symbol < SYMBOLS_PER_SLOT; symbol++) begin
        value[slot][symbol] = 2'($urandom_range(0, 3));
      end
    end
    return value;
  endfunction

  function automatic cm_epoch_cfg_t random_cfg();
    cm_epoch_cfg_t value;
    value.n_beam    = 5'($urandom_range(1, 16));
    value.n_subband = 3'($urandom_range(1, 4));
    value.sweeps    = 4'($urandom_range(4, 10));
    value.k_forget  = 4'($urandom_range(0, 15));
    value.d_delay   = 3'($urandom_range(2, 4));
    value.out_shift = 3'($urandom_range(0, 7));
    value.dl_shift  = 3'($urandom_range(0, 7));
    value.track_en  = 1'($urandom_range(0, 1));
    value.warm_sweeps = 2'($urandom_range(1, 3));
    value.refresh   = 9'($urandom_range(1, 256));
    value.capture_thr = TRK_CAPTURE_W'($urandom());
    value.restart   = 1'($urandom_range(0, 1));
    return value;
  endfunction

  // Directed commit check: expected boundary from the rule, independent of the model
  task automatic expect_commit(string name, longint boundary);
    bit found = 1'b0;
    foreach (commit_cycles[index]) if (commit_cycles[index] == boundary) found = 1'b1;
    if (!found) fail($sformatf("%s: no commit at boundary %0d", name, boundary));
    foreach (commit_cycles[index]) begin
      if (commit_cycles[index] > boundary - 1000 && commit_cycles[index] < boundary) begin
        fail($sformatf("%s: commit too early at %0d", name, commit_cycles[index]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM PULSES AND COMMITS
  // ---------------------------------------------------------------------------
  int random_count;
  bit random_done;
  longint slot_len;

  task automatic random_pulses(int count);
    longint base;
    longint next;
    longint target;
    longint earliest;
    int     offset = int'(static_cfg.pulse_offset);
    repeat (count) begin
      base = segments[segments.size()-1].ul_base;
      next = base + ((cycle - base) / FRAME_CYCLES + 1) * FRAME_CYCLES;
      earliest = cycle + offset + PULSE_LATENCY + 20;
      if (next - WINDOW < earliest) next += FRAME_CYCLES;
      case ($urandom_range(
          0, 3
      ))
        0: target = next - WINDOW + $urandom_range(0, 2 * WINDOW);
        1: target = next + WINDOW + 1 + $urandom_range(0, int'(slot_len) - WINDOW - 2);
        2: begin
          target = next - WINDOW - 1 -
              $urandom_range(0, FRAME_CYCLES - int'(slot_len) - WINDOW - 2);
          if (target < earliest) target = earliest;
        end
        default: target = next + FRAME_CYCLES - WINDOW + $urandom_range(0, 2 * WINDOW);
      endcase
      pulse_at(target - offset - PULSE_LATENCY);
    end
    wait_cycle(cycle + FRAME_CYCLES + 2 * slot_len);
  endtask

  task automatic random_commits();
    while (!random_done) begin
      wait_cycle(cycle + $urandom_range(1000, 3 * int'(slot_len)));
      if (random_done) break;
      shadow_write_at(cycle + 1, random_cfg(), random_table());
      if ($urandom_range(0, 1) == 0) request_commit_at(cycle + $urandom_range(1, 50));
    end
  endtask

  longint frame_start;
  longint boundary;

  // ---------------------------------------------------------------------------
  // DIRECTED DL HOLD LEAD
  // ---------------------------------------------------------------------------
  // Symbol 0 of a slot turns into a sounding symbol inside its lead, by a commit at the boundary into
  // that slot and by an early and a late realignment into slot 0. Each window is required from the
  // air timing alone: 128 cycles before the symbol to 128 cycles after it, every cycle high.
  localparam int HOLD_OFFSET = 200;
  localparam int HOLD_WINDOWS = 3;

  function automatic sym_table_t sound_table(int first_slot, int second_slot);
    sym_table_t value;
    for (int slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) begin
      for (int symbol = 0; symbol < SYMBOLS_PER_SLOT; symbol++) value[slot][symbol] = SYM_UL_DATA;
    end
    value[first_slot][0]  = SYM_UL_SOUND;
    value[second_slot][0] = SYM_UL_SOUND;
    return value;
  endfunction

  task automatic require_window(longint start);
    window_from.push_back(start - DL_HOLD_LEAD);
    window_to.push_back(start + SYM_LONG_30K + DL_HOLD_TAIL - 1);
  endtask

  task automatic hold_lead_case();
    longint start;
    position_t position;

    wait_cycle(20);
    enable = 1'b1;
    pulse_at(40);
    frame_start = 40 + HOLD_OFFSET + PULSE_LATENCY;
    slot_len = SLOT_30K;

    // commit at the boundary into slot 1, written after its lead would have begun
    boundary = next_lead_boundary(frame_start + 1);
    position = ul_position(boundary);
    require_window(boundary);
    shadow_write_at(boundary - 50, random_cfg(), sound_table(position.slot, 0));
    request_commit_at(boundary - 3);
    wait_cycle(boundary + 2);
    expect_commit("commit into a sounding symbol", boundary);

    // early pulse in the middle of slot 7
    start = frame_start + 7 * slot_len + 12345;
    require_window(start);
    pulse_at(start - HOLD_OFFSET - PULSE_LATENCY);

    // late pulse deep into slot 0 of the next frame
    start = start + FRAME_CYCLES + 150000;
    require_window(start);
    pulse_at(start - HOLD_OFFSET - PULSE_LATENCY);
    wait_cycle(start + slot_len);

    if (alarm_count[0] != 1 || alarm_count[1] != 1) begin
      fail($sformatf("alarms early %0d late %0d, expected one each", alarm_count[0], alarm_count[1]));
    end
    if (window_cycles != HOLD_WINDOWS * (DL_HOLD_LEAD + SYM_LONG_30K + DL_HOLD_TAIL)) begin
      fail($sformatf("%0d cycles checked inside the required windows", window_cycles));
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED DISABLE AROUND AN EVENT
  // ---------------------------------------------------------------------------
  // A CTRL write in access phase a clears the enable from a + 1, and the published position is invalid
  // two output stages later, from a + 3. An event due in cycle E is therefore published, with a valid
  // position, exactly when a >= E - 2, and otherwise nothing of it reaches the ports.
  typedef enum int {
    EDGE_START,
    EDGE_LATE,
    EDGE_UL_BOUNDARY,
    EDGE_DL_BOUNDARY
  } edge_kind_e;

  localparam int EDGE_OFFSET = 40;
  localparam int EDGE_FIRST_ACCESS = -6;
  localparam int EDGE_LAST_ACCESS = 2;
  localparam longint LATE_DELAY = 150000;  // a late start in slot 0, after a DL advance of 3 entered slot 1

  int edge_runs;
  int edge_published;
  int edge_dropped;

  task automatic probe_edge(string name, logic seen, bit expected);
    if (seen !== expected) fail($sformatf("%s %0b, expected %0b", name, seen, expected));
  endtask

  task automatic disable_edge(edge_kind_e kind, int advance, int access_offset);
    longint first_start;
    longint event_cycle;
    longint dl_entry;  // natural DL boundary into slot 1
    longint access;
    bit     published;
    string  label;

    segments.delete();
    pulse_starts.delete();
    pulse_cycles.delete();
    disabled_from = -1;
    static_cfg.dl_advance = 4'(advance);
    @(negedge clk);
    enable = 1'b1;
    pulse_at(cycle + 10);
    first_start = segments[0].start;
    dl_entry    = first_start + SLOT_30K - longint'(advance) * SYM_NORMAL_30K;
    case (kind)
      EDGE_START: event_cycle = first_start;
      EDGE_LATE: begin
        event_cycle = first_start + LATE_DELAY;
        pulse_at(event_cycle - EDGE_OFFSET - PULSE_LATENCY);
      end
      EDGE_UL_BOUNDARY: event_cycle = first_start + SLOT_30K;
      default: event_cycle = dl_entry;
    endcase
    access    = event_cycle + access_offset;
    published = access >= event_cycle - 2;
    label     = $sformatf("%s advance %0d access E%s%0d:", kind.name(), advance,
                          access_offset < 0 ? "-" : "+", access_offset < 0 ? -access_offset : access_offset);

    // The late pulse is classified on the published position of cycle E - 1, so none is raised without it
    if (kind == EDGE_LATE && access + 3 <= event_cycle - 1) expected_alarm.delete(event_cycle - 2);

    wait_cycle(event_cycle - 8);
    while (cycle <= event_cycle + 4) begin
      if (cycle == access + 1) begin
        enable        = 1'b0;
        disabled_from = access + 3;
      end
      if (cycle == event_cycle) begin
        probe_edge({label, " UL valid"}, ul_valid, published);
        probe_edge({label, " UL symbol start"}, ul_sym_start, published);
        probe_edge({label, " UL slot start"}, ws_ul_start,
                   published && kind inside {EDGE_START, EDGE_UL_BOUNDARY});
        probe_edge({label, " realign"}, realign, published && kind == EDGE_LATE);
        if (TRX_EN) begin
          probe_edge({label, " DL valid"}, dl_valid, published);
          probe_edge({label, " DL symbol start"}, dl_sym_start,
                     published && (kind == EDGE_DL_BOUNDARY || advance == 0));
          probe_edge({label, " DL slot start"}, ws_dl_start,
                     published && (kind inside {EDGE_START, EDGE_DL_BOUNDARY} ||
                                   (kind == EDGE_UL_BOUNDARY && advance == 0) ||
                                   (kind == EDGE_LATE && dl_entry < event_cycle)));
        end
        if (published) edge_published++;
        else edge_dropped++;
      end
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    edge_runs++;
  endtask

  task automatic disable_edge_case();
    int advances[$];
    advances.push_back(0);
    if (TRX_EN) advances.push_back(3);
    foreach (advances[index]) begin
      for (int kind = EDGE_START; kind <= EDGE_DL_BOUNDARY; kind++) begin
        if (kind == EDGE_DL_BOUNDARY && advances[index] == 0) continue;
        for (int offset = EDGE_FIRST_ACCESS; offset <= EDGE_LAST_ACCESS; offset++) begin
          disable_edge(edge_kind_e'(kind), advances[index], offset);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    cm_epoch_cfg_t restart_cfg;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors                  = 0;
    cycle                   = 0;
    checking                = 1'b0;
    disabled_from           = -1;
    last_missing_check      = -1;
    rst_n                   = 1'b0;
    enable                  = 1'b0;
    frame_pulse             = 1'b0;
    request_write           = 1'b0;
    shadow_write            = 1'b0;
    pulse_window            = 12'(WINDOW);
    static_cfg              = '0;
    static_cfg.scs30        = 1'b1;
    static_cfg.n_prb        = 9'd273;
    static_cfg.ant64        = 1'b1;
    static_cfg.dl_advance   = TRX_EN ? 4'(seed % 14) : 4'd0;
    static_cfg.pulse_offset = 16'd100;
    if ($test$plusargs("hold_lead")) begin
      static_cfg.dl_advance   = 4'd0;
      static_cfg.pulse_offset = 16'(HOLD_OFFSET);
    end
    if ($test$plusargs("disable_edge")) begin
      static_cfg.n_prb        = 9'd24;
      static_cfg.pulse_offset = 16'(EDGE_OFFSET);
    end
    shadow_cfg              = random_cfg();
    shadow_table            = $test$plusargs("hold_lead") ? sound_table(0, 0) :
        $test$plusargs("disable_edge") ? sound_table(0, 1) : random_table();
    model_age               = COMMIT_GAP;
    age_before              = COMMIT_GAP;
    age_boundary            = -1;
    model_cur               = '0;
    model_next              = '0;
    model_table_cur         = '0;
    model_table_next        = '0;
    expect_done             = 1'b0;
    expect_commit_pulse     = 1'b0;
    expect_retire_pulse     = 1'b0;
    expect_restart_pulse    = 1'b0;
    restart_pulses          = 0;
    restart_disabled        = 0;
    last_sound              = -1000;
    last_invalid            = 0;
    enable_prior            = 1'b0;
    hold_cycles             = 0;
    hold_windows            = 0;
    retire_pulses           = 0;
    window_cycles           = 0;
    edge_runs               = 0;
    edge_published          = 0;
    edge_dropped            = 0;

    // Reset ends, model starts in the first cycle after it
    repeat (3) @(negedge clk);
    rst_n            = 1'b1;
    model_cur        = '{cfg: shadow_cfg, first_slot: '0};
    model_next       = model_cur;
    model_table_cur  = shadow_table;
    model_table_next = shadow_table;
    @(negedge clk);
    checking = 1'b1;

    if ($test$plusargs("hold_lead")) begin
      hold_lead_case();
      $display("tb_timing hold lead: %0d cycles, %0d cycles inside %0d required windows, %0d errors",
               cycle, window_cycles, window_from.size(), errors);
      if (errors != 0) begin
        $display("TEST FAILED tb_timing errors=%0d", errors);
        $error("tb_timing FAILED");
      end else $display("TEST PASSED tb_timing checks=%0d", window_cycles);
      $finish;
    end

    if ($test$plusargs("disable_edge")) begin
      disable_edge_case();
      $display("tb_timing disable edge TRX_EN=%0d: %0d runs, events published in %0d and dropped in %0d, %0d errors",
               TRX_EN, edge_runs, edge_published, edge_dropped, errors);
      if (edge_runs != (EDGE_LAST_ACCESS - EDGE_FIRST_ACCESS + 1) * (TRX_EN ? 7 : 3) ||
          edge_published == 0 || edge_dropped == 0) begin
        fail("disable edge runs incomplete");
      end
      if (errors != 0) begin
        $display("TEST FAILED tb_timing errors=%0d", errors);
        $error("tb_timing FAILED");
      end else $display("TEST PASSED tb_timing checks=%0d", edge_runs);
      $finish;
    end

    // -------------------------------------------------------------------------
    // 30 kHz: start, a whole frame, commits around boundaries
    // -------------------------------------------------------------------------
    wait_cycle(20);
    enable = 1'b1;
    pulse_at(40);
    frame_start = 40 + 100 + PULSE_LATENCY;
    slot_len = SLOT_30K;

    // commit with access at B-3 of the second leading boundary: taken there
    boundary = next_lead_boundary(frame_start + 1);
    shadow_write_at(boundary - 10, random_cfg(), random_table());
    request_commit_at(boundary - 3);
    wait_cycle(boundary + 2);
    expect_commit("access at B-3", boundary);

    // 8 boundaries later, access at B-2 misses B and is taken at the following one
    for (int step = 0; step < COMMIT_GAP; step++) boundary = next_lead_boundary(boundary + 1);
    shadow_write_at(boundary - 20, random_cfg(), random_table());
    request_commit_at(boundary - 2);
    wait_cycle(boundary + 2);
    boundary = next_lead_boundary(boundary + 1);
    wait_cycle(boundary + 2);
    expect_commit("access at B-2", boundary);

    // access at B-1 one boundary later must wait for the gap of 8
    boundary = next_lead_boundary(boundary + 1);
    shadow_write_at(boundary - 30, random_cfg(), random_table());
    request_commit_at(boundary - 1);
    // a shadow write at B-3 of the eligible boundary is part of the commit
    for (int step = 1; step < COMMIT_GAP; step++) boundary = next_lead_boundary(boundary + 1);
    shadow_write_at(boundary - 3, random_cfg(), random_table());
    // and one at B-2 is not
    shadow_write_at(boundary - 2, random_cfg(), random_table());
    wait_cycle(boundary + 2);
    expect_commit("gap of 8 after B-1 access", boundary);

    // on-time pulses at both edges of the window
    frame_start += FRAME_CYCLES;
    pulse_at(frame_start + WINDOW - 100 - PULSE_LATENCY);
    frame_start += FRAME_CYCLES;
    pulse_at(frame_start - WINDOW - 100 - PULSE_LATENCY);

    // -------------------------------------------------------------------------
    // 30 kHz: early, late and missing pulses
    // -------------------------------------------------------------------------
    // late by W+1
    frame_start += FRAME_CYCLES;
    pulse_at(frame_start + WINDOW + 1 - 100 - PULSE_LATENCY);
    frame_start = frame_start + WINDOW + 1;

    // commit request pending across the realigned frame
    request_commit_at(frame_start + 5000);

    // early by W+1
    frame_start += FRAME_CYCLES;
    pulse_at(frame_start - WINDOW - 1 - 100 - PULSE_LATENCY);
    frame_start = frame_start - WINDOW - 1;

    // early in the middle of slot 7
    pulse_at(frame_start + 7 * slot_len + 12345 - 100 - PULSE_LATENCY);
    frame_start = frame_start + 7 * slot_len + 12345;

    // late deep into slot 0, after the DL timeline entered slot 1
    frame_start += FRAME_CYCLES;
    pulse_at(frame_start + 150000 - 100 - PULSE_LATENCY);
    frame_start = frame_start + 150000;

    // early two symbols prior the frame end, inside the DL advance
    frame_start += FRAME_CYCLES;
    pulse_at(frame_start - 2 * SYM_NORMAL_30K - 100 - PULSE_LATENCY);
    frame_start = frame_start - 2 * SYM_NORMAL_30K;

    // one frame without a pulse, then an on-time pulse
    frame_start += 2 * FRAME_CYCLES;
    pulse_at(frame_start - 100 - PULSE_LATENCY);
    wait_cycle(frame_start + 2 * slot_len);

    // -------------------------------------------------------------------------
    // 15 kHz: disable, reconfigure, a whole frame
    // -------------------------------------------------------------------------
    @(negedge clk);
    enable = 1'b0;
    disabled_from = cycle + 2;
    checking = 1'b0;
    repeat (4) @(negedge clk);
    checking = 1'b1;
    // a commit request while disabled completes at once, and gives its restart
    restart_cfg = random_cfg();
    restart_cfg.restart = 1'b1;
    shadow_write_at(cycle + 1, restart_cfg, random_table());
    request_commit_at(cycle + 2);
    static_cfg.scs30 = 1'b0;
    static_cfg.dl_advance = TRX_EN ? 4'((seed * 3) % 7) : 4'd0;
    static_cfg.pulse_offset = 16'd7;
    shadow_write_at(cycle + 2, random_cfg(), random_table());
    repeat (4) @(negedge clk);
    segments.delete();
    pulse_starts.delete();
    pulse_cycles.delete();
    disabled_from = -1;
    enable = 1'b1;
    slot_len = SLOT_15K;
    pulse_at(cycle + 10);
    boundary = next_lead_boundary(cycle + 1);
    for (int step = 0; step < COMMIT_GAP; step++) boundary = next_lead_boundary(boundary + 1);
    shadow_write_at(boundary - 50, random_cfg(), random_table());
    request_commit_at(boundary - 3);
    frame_start = segments[segments.size()-1].start + FRAME_CYCLES;
    pulse_at(frame_start - 3 - 7 - PULSE_LATENCY);
    pulse_at(frame_start + 5 * slot_len - 7 - PULSE_LATENCY);
    wait_cycle(frame_start + 5 * slot_len + FRAME_CYCLES + slot_len + 100);

    if (alarm_count[0] != 4) fail($sformatf("%0d early alarms, expected 4", alarm_count[0]));
    if (alarm_count[1] != 2) fail($sformatf("%0d late alarms, expected 2", alarm_count[1]));
    if (alarm_count[2] != 2) fail($sformatf("%0d missing alarms, expected 2", alarm_count[2]));

    // -------------------------------------------------------------------------
    // Random pulses and commits, classified by the model
    // -------------------------------------------------------------------------
    if (!$value$plusargs("random_pulses=%d", random_count)) random_count = 3;
    fork
      random_commits();
    join_none
    random_pulses(random_count);
    random_done = 1'b1;
    wait fork;

    // -------------------------------------------------------------------------
    // SUMMARY
    // -------------------------------------------------------------------------
    $display(
        "tb_timing TRX_EN=%0d DL advance %0d/%0d: %0d cycles, %0d boundaries, %0d symbol starts, %0d commits, alarms early %0d late %0d missing %0d, %0d errors",
        TRX_EN, TRX_EN ? seed % 14 : 0, TRX_EN ? (seed * 3) % 7 : 0, cycle, checked_boundaries,
        checked_symbols, commit_cycles.size(), alarm_count[0], alarm_count[1], alarm_count[2],
        errors);
    $display("DL hold: %0d cycles in %0d windows, %0d retirements", hold_cycles, hold_windows,
             retire_pulses);
    $display("restart pulses %0d with commits taken, %0d with requests completed while disabled",
             restart_pulses, restart_disabled);
    if (TRX_EN && (hold_windows == 0 || retire_pulses == 0)) fail("no DL hold window or retirement seen");
    if (restart_disabled == 0) fail("no restart request completed while disabled");
    if (restart_pulses == 0 || restart_pulses == commit_cycles.size()) begin
      fail("commits with and without a restart not both seen");
    end
    if (errors != 0 || checked_symbols == 0) begin
      $display("TEST FAILED tb_timing errors=%0d", errors);
      $error("tb_timing FAILED");
    end else $display("TEST PASSED tb_timing checks=%0d", checked_symbols);
    $finish;
  end

endmodule
