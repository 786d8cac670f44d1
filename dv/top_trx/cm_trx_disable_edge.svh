  // ---------------------------------------------------------------------------
  // DISABLE AROUND A SLOT START
  // ---------------------------------------------------------------------------
  // The set of occasion 0 goes live at slot 2 with DL_ADVANCE 0, so the UL and
  // DL slot starts coincide. CTRL.ENABLE is then cleared with its access
  // phase in each cycle from S - 6 to S + 2 of three kinds of slot start S:
  // the first frame start after an enable, the natural boundary into slot 1,
  // and the frame start of a late pulse 2,000 cycles into slot 0. Each
  // disable is followed by an enable on a new frame, with UL data and DL
  // symbols in slot 0 of the natural case. The testbench records every event
  // of either published position that comes without its valid flag, and
  // there must be none.
  task disable_edge();
    string kinds[3] = '{"start", "natural", "late"};
    longint unsigned access;
    env.dl_advance = 0;
    env.settings.pulse_offset = 40;
    live_set();
    env.plan_dl_symbols(2, 0, 2);
    env.wait_for_slot(3);
    env.drain_trx();
    expect_live(0, 2);
    edge_disable(env.sys.cycle + 8, access);

    // no sounding from here on, and DL symbols 2 to 5 in every slot
    foreach (env.settings.symbol_table[s, y])
      env.settings.symbol_table[s][y] = (y >= 2 && y <= 5) ? SYM_DL : SYM_UL_DATA;
    foreach (kinds[k]) for (int offset = -6; offset <= 2; offset++) disable_near(kinds[k], offset);

    // run on the weights that stayed live
    edge_enable();
    env.plan_data(0, 0);
    env.plan_data(0, 1);
    env.plan_dl_symbols(0, 2, 2);
    env.wait_for_slot(1);
    env.drain_trx();
    env.wait_until(env.model.timing.symbol_start(1, 7) + 1000);
    expect_position(env.sys.cycle, "POSITION in slot 1 after the last enable");
    check_edge_probes();
  endtask

  // One enable, one slot start and one disable, `offset` cycles from the
  // slot start. The position reads held once the flush is over.
  task disable_near(string kind, int offset);
    longint unsigned boundary;
    longint unsigned access;
    longint unsigned first;
    logic [31:0] late_before;
    logic [31:0] late_after;
    edge_enable();
    first = env.model.timing.frame_start;
    boundary = first;
    if (kind == "natural") begin
      env.plan_data(0, 0);
      env.plan_dl_symbols(0, 2, 2);
      boundary = env.model.timing.slot_start(1);
      env.wait_until(boundary - 2000);
      expect_position(env.sys.cycle, "POSITION before the boundary into slot 1");
    end else if (kind == "late") begin
      env.read_reg(REG_ALARM_COUNT + 12'(4 * ALARM_PULSE_LATE), late_before);
      boundary = first + EDGE_LATE_CUT;
      if (!env.model.timing.pulse_is_late(boundary)) env.fail("late pulse case set up wrongly");
      env.pulse_gen.schedule(boundary - env.settings.pulse_offset - PULSE_TO_FRAME);
    end
    edge_disable(longint'(boundary) + offset, access);
    env.expect_read(REG_POSITION, 32'h0, 32'hFFFF_FFFF, $sformatf("POSITION after a disable at %s offset %0d", kind,
                                                                   offset));
    env.expect_read(REG_ABS_SLOT, 32'h0, 32'hFFFF_FFFF, $sformatf("ABS_SLOT after a disable at %s offset %0d", kind,
                                                                   offset));
    env.checks += 2;

    // The disable holds the published position from access + 3, so a slot
    // start up to access + 2 is published and a later one is not
    if (kind != "start") expect_slot_start(first, 1'b1, kind);
    expect_slot_start(boundary, offset >= -2 && kind != "late", kind);
    if (kind == "late") expect_realign(boundary, offset >= -2);
    expect_valid_fall(access, kind != "start" || offset >= -2, kind);

    // A pulse counts only while the enable holds up to S - 3, and a disable
    // lowers it from the cycle after its access phase
    if (kind == "late") begin
      int want = (offset >= -3) ? 1 : 0;
      int added;
      env.read_reg(REG_ALARM_COUNT + 12'(4 * ALARM_PULSE_LATE), late_after);
      added = int'(late_after[15:0]) - int'(late_before[15:0]);
      env.model.events[EVENT_PULSE_LATE] += want;
      env.checks++;
      if (added != want)
        env.fail($sformatf("a disable at the late frame start offset %0d adds %0d late pulse alarms, expected %0d",
                           offset, added, want));
    end
    $display("disable_edge: %s slot start in cycle %0d, disable access phase in cycle %0d (offset %0d)", kind,
             boundary, access, offset);
  endtask

  // The disable flushes both directions. Nothing is in flight, because the
  // traffic of the case ends a symbol or more before it.
  task edge_disable(longint unsigned at, output longint unsigned access);
    logic [31:0] value;
    int guard = 0;
    int dl_ready = 0;
    env.disable_flush(access, at);
    env.dl_scoreboard.cut(access + 2, 1'b0, env.dl_out.in_progress());
    env.dl_driver.flush();
    env.dl.reset();
    env.dl.array_free = '1;
    do begin
      env.read_reg(REG_CTRL, value);
      if (env.dl_driver.vif.tready !== 1'b0) dl_ready++;
    end while (value[CTRL_SOFT_RESET] && guard++ < 200);
    env.dl_checks += 2;
    if (value[CTRL_SOFT_RESET] || value[CTRL_ENABLE]) env.fail($sformatf("CTRL reads %h after the disable", value));
    if (dl_ready != 0) env.fail($sformatf("s_dl_tready high in %0d sampled cycles of the disable", dl_ready));

    // slot numbers restart with the next alignment, and the active banks stay live
    for (int s = 0; s < SUBBAND_MAX; s++) begin
      bit live = env.model.weights.live_slot[s].size() > 0;
      env.model.weights.live_slot[s].delete();
      env.model.weights.live_bank[s].delete();
      if (!live) continue;
      env.model.weights.live_slot[s].push_back(-1000000);
      env.model.weights.live_bank[s].push_back(env.model.weights.active[s]);
    end
    env.model.epochs.delete();
    env.model.last_commit_valid = 1'b0;
    env.model.reset();
    env.sound.sequencer_free = 0;
    env.sound.sequencer_free_late = 0;
    env.realigned = 1'b1;
  endtask

  // Shadow settings committed while disabled, enable, first pulse 40 cycles on
  task edge_enable();
    cm_model_epoch epoch;
    logic error;
    env.write_shadow_trx();
    env.request_commit();
    env.apb.write(REG_CTRL, 32'h1 << CTRL_ENABLE, error);
    if (error) env.fail("enable refused");
    env.dl.array_free = env.apb.last_access + 1;
    epoch = env.settings_epoch();
    epoch.first_slot = -1000000;
    env.model.add_epoch(epoch);
    env.dl.cal.follow();
    env.align_frame(env.sys.cycle + 40);
    env.ul_monitor.enabled = 1'b1;
  endtask

  // POSITION and ABS_SLOT against the model, read well inside a symbol. With
  // DL_ADVANCE 0 the DL absolute slot is the UL one.
  task expect_position(longint unsigned cycle, string what);
    int abs_slot;
    int slot;
    int symbol;
    logic [31:0] want;
    env.model.timing.position(cycle, abs_slot, slot, symbol);
    want = {1'b1, 5'h0, 10'(abs_slot / env.model.timing.slots_per_frame()), 4'h0, 4'(symbol), 3'h0, 5'(slot)};
    env.expect_read(REG_POSITION, want, 32'h83FF_0F1F, what);
    env.expect_read(REG_ABS_SLOT, {16'(abs_slot), 16'(abs_slot)}, 32'hFFFF_FFFF, what);
    env.checks += 2;
  endtask

  function void expect_slot_start(longint unsigned cycle, bit wanted, string kind);
    bit seen = 1'b0;
    foreach (probe_ul_slot_start[i]) if (probe_ul_slot_start[i] == cycle) seen = 1'b1;
    env.checks++;
    if (seen != wanted)
      env.fail($sformatf("%s: UL slot start %s in cycle %0d", kind, wanted ? "missing" : "published", cycle));
  endfunction

  function void expect_realign(longint unsigned cycle, bit wanted);
    bit seen = 1'b0;
    foreach (probe_realign[i]) if (probe_realign[i] == cycle) seen = 1'b1;
    env.checks++;
    if (seen != wanted)
      env.fail($sformatf("realignment pulse at the late frame start in cycle %0d %s", cycle,
                         wanted ? "missing" : "published"));
  endfunction

  // Counters that ran until the disable stop in access + 3 in both
  // directions, and counters never started give no fall
  function void expect_valid_fall(longint unsigned access, bit running, string kind);
    longint unsigned falls[2][$];
    falls[0] = probe_ul_valid_fall.find(c) with (c + 16 >= access && c <= access + 64);
    falls[1] = probe_dl_valid_fall.find(c) with (c + 16 >= access && c <= access + 64);
    for (int d = 0; d < (env.scoreboard.dl_subject ? 2 : 1); d++) begin
      env.checks++;
      if (running ? (falls[d].size() != 1 || falls[d][0] != access + 3) : falls[d].size() != 0)
        env.fail($sformatf("%s: %s valid flag falls %0d times near the disable in cycle %0d, first in %0d", kind,
                           d ? "DL" : "UL", falls[d].size(), access, (falls[d].size() > 0) ? falls[d][0] : 0));
    end
  endfunction

  function void check_edge_probes();
    env.checks++;
    foreach (probe_event_invalid[i])
      if (i < 10) env.fail($sformatf("position event with the valid flag low in cycle %0d", probe_event_invalid[i]));
    $display("disable_edge: %0d UL slot starts and %0d realignments published, %0d events without valid",
             probe_ul_slot_start.size(), probe_realign.size(), probe_event_invalid.size());
  endfunction
