// ---------------------------------------------------------------------------
// TRX ENVIRONMENT
// ---------------------------------------------------------------------------
// The sounding environment with the downlink ports added. Weights come from
// real sounding occasions through the sounding model, so every DL test
// starts with an occasion whose set goes live before its DL traffic.
class cm_trx_env extends cm_sound_env;
  cm_dl_chain dl;
  cm_dl_driver dl_driver;
  cm_dl_in_monitor dl_monitor;
  cm_dl_scoreboard dl_scoreboard;
  cm_dl_out_monitor dl_out;
  int dl_advance = 2;
  int dl_lead = 40;  // first DL vector after the DL symbol start
  int dl_spacing = 4;  // cycles between planned DL vectors
  int layer_shift = 1;  // random layers at half of full scale
  bit dl_zero_allowed;
  bit ul_errors_allowed;  // a reset test loses UL vectors on purpose
  bit single_layer_qpsk;  // layer 0 at +-8192 on I and Q, for the channel projection
  int dl_checks;

  // cover points
  cm_dl_error_e cov_dl_error;
  int cov_dl_ready;

  // Explicit bins, because automatic ones are not counted in Verilator
  covergroup cg_dl_error;
    coverpoint cov_dl_error {
      bins slot = {DL_ERR_SLOT};
      bins symbol = {DL_ERR_SYMBOL};
      bins subcarrier = {DL_ERR_SUBCARRIER};
      bins range = {DL_ERR_RANGE};
      bins last = {DL_ERR_LAST};
      bins subband = {DL_ERR_SUBBAND};
      bins short_symbol = {DL_ERR_SHORT_SYMBOL};
      bins symbol_type = {DL_ERR_SYMBOL_TYPE};
      bins overflow = {DL_ERR_OVERFLOW};
    }
  endgroup

  covergroup cg_dl_ready;
    coverpoint cov_dl_ready {bins ready_always = {0}; bins ready_random = {1}; bins ready_stalls = {2};}
  endgroup

  function new(virtual cm_sys_if sys, virtual cm_ul_if ul, virtual cm_beam_if beam, virtual cm_apb_if apb_if,
               virtual cm_axi_wr_if axi_if, virtual cm_dl_in_if dl_in, virtual cm_dl_out_if dl_out_if,
               int n_ant_build, longint unsigned seed);
    super.new(sys, ul, beam, apb_if, axi_if, n_ant_build, seed);
    dl = new(model);
    model.keep_ops = 1'b1;
    dl_scoreboard = new();
    scoreboard.dl_subject = 1'b1;
    dl_driver = new(dl_in, sys);
    dl_monitor = new(dl_in, sys, dl);
    dl_out = new(dl_out_if, sys, rng, dl_scoreboard);
    dl_out.n_port_used = n_ant_build / PORT_ANT;
    dl_scoreboard.n_port_used = n_ant_build / PORT_ANT;
    settings.cfg.sweeps = 4'd4;
    settings.cfg.dl_shift = 3'd2;
    cg_dl_error = new();
    cg_dl_ready = new();
  endfunction

  task start_trx();
    if (cm_dl_precode::self_check() != 0) fail("the model's precode arithmetic fails its known answers");
    start();
    fork
      dl_driver.run();
      dl_monitor.run();
      dl_out.run();
      forward_dl();
      note_ul_ops();
    join_none
  endtask

  // At the falling edge every UL vector of the cycle has been formed
  task note_ul_ops();
    forever begin
      @(negedge sys.clk);
      dl.note_ul_ops(sys.cycle - 1);
    end
  endtask

  task forward_dl();
    forever begin
      @(posedge sys.clk);
      while (dl.produced.size() > 0) dl_scoreboard.expect_vector(dl.produced.pop_front());
    end
  endtask

  // ---------------------------------------------------------------------------
  // SYMBOL TABLE
  // ---------------------------------------------------------------------------
  // TDD pattern of five slots: UL with sounding in symbol 3, UL, DL, a
  // special slot (DL, a guard symbol, UL data, UL sounding, UL data) and DL.
  // With a DL advance of 2 the DL slot after the special slot starts under
  // its UL sounding symbol, and the first DL symbols of slot 2 run beside
  // the last UL symbols of slot 1.
  function cm_sym_type_e pattern_type(int slot, int symbol);
    case (slot % 5)
      0: return (symbol == 3) ? SYM_UL_SOUND : SYM_UL_DATA;
      1: return SYM_UL_DATA;
      3: begin
        if (symbol < 10) return SYM_DL;
        if (symbol == 10) return SYM_IDLE;
        return (symbol == 12) ? SYM_UL_SOUND : SYM_UL_DATA;
      end
      default: return SYM_DL;
    endcase
  endfunction

  function void tdd_pattern();
    foreach (settings.symbol_table[s, y]) settings.symbol_table[s][y] = pattern_type(s, y);
  endfunction

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  task write_static_trx();
    logic [31:0] static0 = '0;
    write_static();
    static0[8:0] = 9'(settings.n_prb);
    static0[12] = settings.ant64;
    static0[16] = settings.scs30;
    static0[27:24] = 4'(dl_advance);
    write_reg(REG_STATIC0, static0);
    dl.set_advance(dl_advance);
  endtask

  task write_shadow_trx();
    logic [31:0] shadow1 = '0;
    write_shadow();
    shadow1[2:0]   = settings.cfg.d_delay;
    shadow1[10:8]  = settings.cfg.out_shift;
    shadow1[18:16] = settings.cfg.dl_shift;
    write_reg(REG_SHADOW1, shadow1);
  endtask

  // Calibration entries from an index on, through the auto-incrementing
  // CAL_DATA. While the block is disabled the tables follow the shadow.
  task write_cal(int antenna, int subband, logic [CPX_W-1:0] values[$], bit enabled);
    write_reg(REG_CAL_INDEX, 32'(antenna) | (32'(subband) << 8));
    dl.cal.set_index(antenna, subband);
    foreach (values[i]) begin
      write_reg(REG_CAL_DATA, values[i]);
      dl.cal.write(values[i]);
    end
    if (!enabled) dl.cal.follow();
  endtask

  // A Q2.14 factor of magnitude 0.5 to 1.5 at a random phase
  function logic [CPX_W-1:0] random_cal();
    real magnitude = 0.5 + real'(rng.below(1001)) / 1000.0;
    real phase = TWO_PI * real'(rng.below(4096)) / 4096.0;
    return {quantize(16384.0 * magnitude * $sin(phase)), quantize(16384.0 * magnitude * $cos(phase))};
  endfunction

  // Static settings, shadow values committed ahead of the first frame, enable
  task bring_up_trx();
    cm_model_epoch epoch;
    expect_read(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
    expect_read(REG_BUILD, {15'h0, 1'b1, 3'h0, 5'(n_ant_build / 4), 8'(n_ant_build)}, 32'hFFFF_FFFF, "BUILD");
    write_static_trx();
    write_shadow_trx();
    request_commit();
    enable(1'b1);
    epoch = settings_epoch();
    epoch.first_slot = -1000000;
    model.add_epoch(epoch);
    dl.cal.follow();
  endtask

  // A commit in TRX64 is taken at the first DL slot boundary B >= a + 3, at
  // least 8 boundaries after the previous commit since enable
  function int commit_trx(longint unsigned access, cm_model_epoch epoch);
    int abs_slot;
    int slot;
    int symbol;
    void'(dl.position(access + 3, abs_slot, slot, symbol));
    // DL slot 0 of the first frame starts before the frame start, so compare signed
    if (longint'(dl.slot_start(abs_slot)) < longint'(access + 3)) abs_slot++;
    if (model.last_commit_valid && abs_slot - model.last_commit_slot < 8) abs_slot = model.last_commit_slot + 8;
    epoch.first_slot = abs_slot;
    epoch.first_cycle = dl.slot_start(abs_slot);
    model.last_commit_valid = 1'b1;
    model.last_commit_slot = abs_slot;
    model.epochs.push_back(epoch);
    dl.cal.commit(abs_slot);
    return abs_slot;
  endfunction

  task start_traffic_trx();
    bring_up_trx();
    align_frame(sys.cycle + 40);
    ul_monitor.enabled = 1'b1;
    dl_monitor.enabled = 1'b1;
    dl_monitor.check_hold = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // ACTIVATION
  // ---------------------------------------------------------------------------
  // As in the sounding environment, but the set is made live in the model at
  // the DL boundary of its go-live slot, which comes first in TRX64. Vectors
  // of older slots still read the bank that was active before.
  task activate_trx(int abs_slot);
    int my_generation = generation;
    cm_sound_occasion occasion;
    cm_sound_set set;
    longint unsigned close;
    wait_for_slot(abs_slot + 1);
    close = sys.cycle + SOUND_CLOSE_GUARD;
    wait_until(close + 16);
    if (generation != my_generation) return;
    occasion = sound.take_occasion(abs_slot);
    if (occasion == null) begin
      fail($sformatf("the model has no occasion in slot %0d", abs_slot));
      return;
    end
    set = sound.run_occasion(occasion, close);
    $display("model: %s", set.describe());
    judge_dl(set);
    if (set.live_slot < 0) return;
    wait_until(dl.slot_start(set.live_slot));
    if (generation != my_generation || set.abandoned) return;
    sound.inject(model.weights, set);
    $display("model: set of occasion %0d live from slot %0d for UL (cycle %0d) and DL (cycle %0d)", set.occasion,
             set.live_slot, model.timing.slot_start(set.live_slot), dl.slot_start(set.live_slot));
  endtask

  // A set live for DL but not yet for UL is made live for UL in the first
  // cycle of a soft reset, with no switch record, so UL vectors of older
  // slots that arrive after the reset use it as well
  function void soft_reset_catch_up(longint unsigned cycle);
    foreach (sound.sets[i]) begin
      logic [3:0] switched = sound.sets[i].switched();
      if (!sound.sets[i].injected || model.timing.slot_start(sound.sets[i].live_slot) <= cycle) continue;
      for (int s = 0; s < SUBBAND_MAX; s++)
        if (switched[s] && model.weights.live_slot[s].size() > 0)
          model.weights.live_slot[s][model.weights.live_slot[s].size()-1] = -1000000;
      $display("model: set of occasion %0d made live for UL by the soft reset in cycle %0d", sound.sets[i].occasion,
               cycle);
    end
  endfunction

  // The sounding model judges the deadline and the go-live slot at UL
  // boundaries. TRX64 judges the deadline at the DL boundary of the go-live
  // slot, and UL takes a set only after DL has taken it. A late set goes live
  // at the first DL boundary after it completes and at the UL boundary of the
  // same slot, so a set that completes between the DL and the UL boundary of
  // a slot is late in both directions. A DL boundary inside the completion
  // window cannot be predicted.
  function void judge_dl(cm_sound_set set);
    int go_live = set.occasion + set.d_delay;
    int dl_slot = go_live;
    if (set.skipped || set.live_slot < 0) return;
    while (dl.slot_start(dl_slot) <= set.done_late) dl_slot++;
    for (int x = go_live; x <= dl_slot; x++)
      if (set.done_early < dl.slot_start(x) && set.done_late >= dl.slot_start(x))
        fail($sformatf("set of occasion %0d may complete on either side of the DL boundary of slot %0d", set.occasion,
                       x));
    if (dl_slot > go_live) begin
      if (!set.deadline) sound.deadlines++;
      set.deadline = 1'b1;
      set.alarm_early = dl.slot_start(go_live) + 1;
      if (set.request_early + 1 > set.alarm_early) set.alarm_early = set.request_early + 1;
      set.alarm_late = dl.slot_start(go_live) + 1;
      if (set.request_late + 1 > set.alarm_late) set.alarm_late = set.request_late + 1;
      set.alarm_late += SOUND_ALARM_LAG;
    end
    if (dl_slot != set.live_slot) begin
      $display("model: set of occasion %0d is late for DL, so it goes live in both directions at slot %0d, not %0d",
               set.occasion, dl_slot, set.live_slot);
      set.live_slot = dl_slot;
    end
  endfunction

  function void occasion_trx(int abs_slot, int symbol);
    cov_symbol = SYM_UL_SOUND;
    cg_symbol.sample();
    plan_sound_symbol(abs_slot, symbol);
    fork
      activate_trx(abs_slot);
    join_none
  endfunction

  // ---------------------------------------------------------------------------
  // DL STIMULUS
  // ---------------------------------------------------------------------------
  function logic [BEAM_MAX*CPX_W-1:0] random_layers();
    logic [BEAM_MAX*CPX_W-1:0] data;
    for (int l = 0; l < BEAM_MAX; l++) begin
      logic [IQ_W-1:0] re = IQ_W'(rng.next());
      logic [IQ_W-1:0] im = IQ_W'(rng.next());
      data[CPX_W*l+:CPX_W] = {IQ_W'($signed(im) >>> layer_shift), IQ_W'($signed(re) >>> layer_shift)};
    end
    if (single_layer_qpsk)
      data[CPX_W-1:0] = {rng.chance(50) ? 16'sd8192 : -16'sd8192, rng.chance(50) ? 16'sd8192 : -16'sd8192};
    return data;
  endfunction

  // One DL vector of a symbol, correctly tagged
  function cm_dl_beat dl_beat(int slot, int symbol, int subcarrier, int n_sc, cm_model_epoch epoch,
                              longint unsigned cycle);
    cm_dl_beat beat = new();
    beat.cycle = cycle;
    beat.data = random_layers();
    beat.tag = '0;
    beat.tag.slot = SLOT_W'(slot);
    beat.tag.symbol = SYMBOL_W'(symbol);
    beat.tag.subcarrier = SUBCARRIER_W'(subcarrier);
    beat.tag.subband = SUBBAND_W'(model.subband_of(subcarrier, int'(epoch.cfg.n_subband)));
    beat.last = (subcarrier == n_sc - 1);
    return beat;
  endfunction

  // Every vector of one DL symbol, one every dl_spacing cycles, with one
  // error on request at vector error_at
  function void plan_dl_symbol(int abs_slot, int symbol, cm_dl_error_e error = DL_ERR_NONE, int error_at = -1,
                               int first = 0);
    int n_sc = SUBCARRIERS_PER_PRB * settings.n_prb;
    int slot = slot_in_frame(abs_slot);
    cm_model_epoch epoch = model.epoch_of(abs_slot);
    longint unsigned start = dl.symbol_start(abs_slot, symbol) + dl_lead;
    cm_dl_beat beat;
    cov_symbol = epoch.symbol_table[slot][symbol];
    cg_symbol.sample();
    if (error != DL_ERR_NONE) begin
      cov_dl_error = error;
      cg_dl_error.sample();
    end

    for (int i = first; i < n_sc; i++) begin
      if (error == DL_ERR_SHORT_SYMBOL && i >= error_at) break;
      beat = dl_beat(slot, symbol, i, n_sc, epoch, start + dl_spacing * (i - first));
      if (i == error_at) begin
        case (error)
          DL_ERR_SLOT: beat.tag.slot = SLOT_W'((slot + 1) % model.timing.slots_per_frame());
          DL_ERR_SYMBOL: beat.tag.symbol = SYMBOL_W'((symbol + 1) % SYMBOLS_PER_SLOT);
          DL_ERR_SUBCARRIER: beat.tag.subcarrier = SUBCARRIER_W'(i + 1);
          DL_ERR_LAST: beat.last = 1'b1;
          DL_ERR_SUBBAND: beat.tag.subband = '0;
          default: ;
        endcase
      end
      dl_driver.add(beat);
      // one vector past the last subcarrier
      if (error == DL_ERR_RANGE && i == n_sc - 1) begin
        cm_dl_beat extra = new();
        extra.cycle = beat.cycle + dl_spacing;
        extra.data = random_layers();
        extra.tag = beat.tag;
        extra.tag.subcarrier = SUBCARRIER_W'(n_sc);
        extra.last = 1'b1;
        dl_driver.add(extra);
      end
    end
  endfunction

  function void plan_dl_symbols(int abs_slot, int first_symbol, int count);
    for (int y = first_symbol; y < first_symbol + count; y++) plan_dl_symbol(abs_slot, y);
  endfunction

  // A DL symbol that a realignment cuts. Vectors follow every dl_spacing
  // cycles up to a burst of DL_CUT_BURST vectors offered back to back from
  // DL_CUT_BURST + 2 cycles before last_take, which fills the DL ingress as
  // the hold rises. That is 16 vectors above the rate, as the contract allows.
  function void plan_dl_cut(int abs_slot, int symbol, longint unsigned last_take);
    int n_sc = SUBCARRIERS_PER_PRB * settings.n_prb;
    int slot = slot_in_frame(abs_slot);
    cm_model_epoch epoch = model.epoch_of(abs_slot);
    longint unsigned start = dl.symbol_start(abs_slot, symbol) + dl_lead;
    longint unsigned burst_from = last_take - DL_CUT_BURST - 2;
    int burst = 0;
    cov_symbol = epoch.symbol_table[slot][symbol];
    cg_symbol.sample();
    for (int i = 0; i < n_sc && burst < DL_CUT_BURST; i++) begin
      longint unsigned cycle = start + dl_spacing * i;
      if (cycle >= burst_from) begin
        cycle = burst_from + burst;
        burst++;
      end
      dl_driver.add(dl_beat(slot, symbol, i, n_sc, epoch, cycle));
    end
  endfunction

  // A sounding occasion on the timeline that a realignment in cycle start
  // sets up. The model keeps the old timeline until that cycle, so the
  // symbol is planned against a copy aligned ahead of time.
  function void occasion_after(longint unsigned start, int abs_slot, int symbol);
    cm_model_timing running = model.timing;
    cm_model_timing ahead = new();
    ahead.scs30 = running.scs30;
    ahead.align(start, abs_slot);
    model.timing = ahead;
    occasion_trx(abs_slot, symbol);
    model.timing = running;
  endfunction

  // Both timelines realigned in cycle start, slot abs_slot starting there
  task realign_at(longint unsigned start, int abs_slot, bit early);
    wait_until(start);
    sound.realign(start);
    model.timing.align(start, abs_slot);
    model.realign(start);
    dl.realign(start);
    realigned = 1'b1;
    if (early) model.events[EVENT_PULSE_EARLY]++;
    else model.events[EVENT_PULSE_LATE]++;
  endtask

  // A DL beat that is never taken ends the wait after four symbols, and fails
  task drain_trx();
    longint unsigned give_up;
    drain();
    give_up = ((dl_driver.last_planned > sys.cycle) ? dl_driver.last_planned : sys.cycle) + 4 * SYM_NORMAL_30K;
    while (dl_driver.pending() > 0 && sys.cycle < give_up) wait_cycles(64);
    if (dl_driver.pending() > 0) fail($sformatf("%0d DL beats were never taken", dl_driver.pending()));
    wait_cycles(DL_LATENCY + 64);
    for (int i = 0; i < 200 && dl_scoreboard.expected.size() > 0; i++) wait_cycles(64);
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task check_dl_counters(string what = "");
    logic [31:0] value;
    int want[DL_EVENT_KINDS];
    dl.events[DL_EVENT_EGRESS_DROP] = dl_scoreboard.egress_drops + dl_scoreboard.late_drops;
    foreach (want[k]) want[k] = (dl.events[k] > 16'hFFFF) ? 16'hFFFF : dl.events[k];
    for (int k = 0; k < DL_EVENT_KINDS; k++) begin
      read_reg(REG_ALARM_COUNT + 12'(4 * (ALARM_DL_TAG + k)), value);
      dl_checks++;
      if (int'(value[15:0]) != want[k])
        fail($sformatf("%sALARM_COUNT[%0d]: expected %0d events, read %0d", what, ALARM_DL_TAG + k, want[k],
                       value[15:0]));
    end
    read_reg(REG_STATUS, value);
    for (int k = 0; k < DL_EVENT_KINDS; k++) begin
      if (value[ALARM_DL_TAG+k] != (want[k] != 0))
        fail($sformatf("%sSTATUS bit %0d reads %0b, expected %0b", what, ALARM_DL_TAG + k, value[ALARM_DL_TAG+k],
                       want[k] != 0));
    end
  endtask

  task finish_trx(string test_name, output bit pass);
    wait_sets();
    check_reports();
    if (ul_errors_allowed) begin
      model.events[EVENT_DEADLINE] = 0;
      model.events[EVENT_NO_BANK]  = sound.skipped;
      foreach (sound.sets[i]) if (sound.sets[i].completes() && sound.sets[i].deadline) model.events[EVENT_DEADLINE]++;
      check_counters();
      checks += counters_checked;
    end else begin
      check_sound_counters();
    end
    check_dl_counters();
    pass = report(test_name);
    if (!dl_scoreboard.final_check(test_name, dl_zero_allowed)) pass = 1'b0;
    if (dl_monitor.hold_errors != 0 || dl_out.hold_errors != 0 || dl_out.idle_errors != 0) pass = 1'b0;
    $display("%s: DL beats taken %0d, passed %0d, precoded %0d (%0d non-zero); events tag %0d underrun %0d sched_drop %0d egress_drop %0d",
             test_name, dl.taken, dl.passed, dl.precoded, dl.nonzero, dl.events[DL_EVENT_TAG],
             dl.events[DL_EVENT_UNDERRUN], dl.events[DL_EVENT_SCHED_DROP], dl.events[DL_EVENT_EGRESS_DROP]);
    $display("%s: DL hold cycles %0d, tready low outside the hold with a beat waiting %0d cycles, port stalls %0d %0d %0d %0d",
             test_name, dl_monitor.hold_cycles, dl_monitor.stalls_outside_hold, dl_out.stall_cycles[0],
             dl_out.stall_cycles[1], dl_out.stall_cycles[2], dl_out.stall_cycles[3]);
    foreach (dl_scoreboard.cases[i]) $display("CASE %s: %s", test_name, dl_scoreboard.cases[i]);
    checks += dl_scoreboard.compared + dl_checks;
  endtask
endclass
