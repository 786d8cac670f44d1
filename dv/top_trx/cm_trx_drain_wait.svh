  // ---------------------------------------------------------------------------
  // DRAIN WAIT
  // ---------------------------------------------------------------------------
  // DL vectors are offered to the MAC array while a UL vector waits for the
  // drain registers. The DL hold keeps DL input away from sounding, so the
  // test uses the early realignment of trx_realign_early_dl: with a
  // pulse_offset of 2 the hold lead is 3 cycles, and DL vectors taken just
  // before it are still in the DL ingress when the sounding symbol of the new
  // frame starts. That symbol jumps over subcarriers twice, so the run of
  // subband 1 keeps one vector and the vector that ends it waits while the run
  // of subband 0 drains.
  task dl_drain_wait();
    int offset = 2;
    int abs_slot;
    int late_before;
    longint unsigned start;
    longint unsigned pulse;
    longint unsigned sound_end;
    env.dl_advance = 0;
    env.settings.pulse_offset = offset;
    env.settings.lead = 0;
    env.settings.bursts = 1'b0;
    env.settings.skew_max = 0;
    env.ul_errors_allowed = 1'b1;  // the two jumps fail the UL tag check
    foreach (env.settings.symbol_table[s, y])
      env.settings.symbol_table[s][y] = (s == 0 && y == 0) ? SYM_UL_SOUND : (s == 1 && y >= 12) ? SYM_UL_DATA : SYM_DL;
    env.new_channel();
    env.start_traffic_trx();
    env.occasion_trx(0, 0);
    env.plan_data(1, 12);
    env.plan_data(1, 13);
    env.plan_dl_symbol(2, 4);

    // early pulse that cuts DL symbol 5 of slot 2 during a DL burst
    start = env.dl.symbol_start(2, 5) + env.dl_lead + env.dl_spacing * 150;
    pulse = start - offset - PULSE_TO_FRAME;
    env.plan_dl_cut(2, 5, pulse + 4);
    env.pulse_gen.schedule(pulse);
    if (env.model.timing.pulse_is_late(start)) env.fail("pulse case set up wrongly");
    abs_slot = env.model.timing.abs_slot_at(start) + 1;
    jumps_after(start, abs_slot);
    env.wait_until(pulse);
    env.dl_driver.flush();
    env.realign_at(start, abs_slot, 1'b1);
    sound_end = env.model.timing.symbol_start(abs_slot, 1);
    $display("%s: pulse in cycle %0d at offset %0d, frame start %0d in absolute slot %0d, sounding to cycle %0d",
             name, pulse, offset, start, abs_slot, sound_end);
    env.plan_dl_symbol(abs_slot, 2);

    // the case must have happened in the model's replay of the scheduler
    env.wait_until(sound_end + DL_HOLD_AFTER + 64);
    late_before = env.dl.late;
    env.check_dl_counters("after the sounding symbol: ");
    env.dl_checks += 2;
    $display("%s: %0d array boundaries idled for the drain registers with a DL vector offered, %0d late DL vectors, %0d of them held by the wait",
             name, env.dl.drain_wait_cycles, late_before, env.dl.drain_late);
    if (env.dl.drain_wait_cycles == 0)
      env.fail("no DL vector was offered while a UL vector waited for the drain registers");
    if (env.dl.drain_late == 0) env.fail("no DL vector held by a drain wait was dropped as late");

    env.wait_until(env.model.timing.slot_start(abs_slot + 1) + SOUND_CLOSE_GUARD + 100);
    env.drain_trx();
    env.dl_checks++;
    if (env.dl.late != late_before || env.dl_scoreboard.late_drops != late_before)
      env.fail($sformatf("late DL vectors: %0d after the sounding symbol, %0d in the model and %0d dropped at the end",
                         late_before, env.dl.late, env.dl_scoreboard.late_drops));
    expect_live(abs_slot, abs_slot + 2);
  endtask

  // As dl_drain_wait, with a sounding symbol in order whose subband tags
  // give one or two drain waits right after a short dense stretch. Subband 0
  // runs for +LIMIT_RUN vectors from cycle +LIMIT_LEAD of the symbol, and
  // each later subband up to +LIMIT_WAITS + 1 gets one vector, which comes at
  // once and waits for the drain of the run before the last. The rest of the
  // symbol starts late enough for the held DL vectors to be taken after the
  // wait. A UL vector in the cut DL symbol (+LIMIT_DROP) costs the array one
  // cycle, which moves the DL takes by one against the UL ones. The defaults
  // were chosen with the model on this seed, so that one held vector is taken
  // in the last cycle still on time, or (past) in the cycle after it, and the
  // test fails when no held vector is.
  task dl_drain_limit(bit past);
    int offset = 2;
    int lead = 0;
    int run = past ? 21 : 17;
    int waits = past ? 1 : 2;
    int drop = past ? 0 : 1;
    int abs_slot;
    int late_before;
    longint unsigned start;
    longint unsigned pulse;
    longint unsigned sound_end;
    void'($value$plusargs("LIMIT_LEAD=%d", lead));
    void'($value$plusargs("LIMIT_RUN=%d", run));
    void'($value$plusargs("LIMIT_WAITS=%d", waits));
    void'($value$plusargs("LIMIT_DROP=%d", drop));
    env.dl_advance = 0;
    env.settings.pulse_offset = offset;
    env.settings.lead = 0;
    env.settings.bursts = 1'b0;
    env.settings.skew_max = 0;
    foreach (env.settings.symbol_table[s, y])
      env.settings.symbol_table[s][y] = (s == 0 && y == 0) ? SYM_UL_SOUND : (s == 1 && y >= 12) ? SYM_UL_DATA : SYM_DL;
    env.new_channel();
    env.start_traffic_trx();
    env.occasion_trx(0, 0);
    env.plan_data(1, 12);
    env.plan_data(1, 13);
    env.plan_dl_symbol(2, 4);

    // early pulse that cuts DL symbol 5 of slot 2 during a DL burst
    start = env.dl.symbol_start(2, 5) + env.dl_lead + env.dl_spacing * 150;
    pulse = start - offset - PULSE_TO_FRAME;
    env.plan_dl_cut(2, 5, pulse + 4);
    if (drop != 0) ul_drop_at(2, 5, pulse - 8);
    env.pulse_gen.schedule(pulse);
    if (env.model.timing.pulse_is_late(start)) env.fail("pulse case set up wrongly");
    abs_slot = env.model.timing.abs_slot_at(start) + 1;
    limit_after(start, abs_slot, lead, run, waits);
    env.wait_until(pulse);
    env.dl_driver.flush();
    env.realign_at(start, abs_slot, 1'b1);
    sound_end = env.model.timing.symbol_start(abs_slot, 1);
    $display("%s: pulse in cycle %0d, frame start %0d in slot %0d, run of %0d vectors from cycle %0d, %0d waits", name,
             pulse, start, abs_slot, run, start + lead, waits);
    env.plan_dl_symbol(abs_slot, 2);

    env.wait_until(sound_end + DL_HOLD_AFTER + 64);
    late_before = env.dl.late;
    env.check_dl_counters("after the sounding symbol: ");
    env.dl_checks += 2;
    $display("%s: %0d array boundaries idled for the drain registers with a DL vector offered, %0d late DL vectors, %0d of them held by the wait, %0d held and taken at the late limit, %0d one cycle after it",
             name, env.dl.drain_wait_cycles, late_before, env.dl.drain_late, env.dl.drain_limit, env.dl.drain_past);
    if (env.dl.drain_wait_cycles == 0)
      env.fail("no DL vector was offered while a UL vector waited for the drain registers");
    if ((past ? env.dl.drain_past : env.dl.drain_limit) == 0)
      env.fail($sformatf("no DL vector held by a drain wait was taken %s its late limit",
                         past ? "one cycle after" : "at"));

    env.wait_until(env.model.timing.slot_start(abs_slot + 1) + SOUND_CLOSE_GUARD + 100);
    env.drain_trx();
    env.dl_checks++;
    if (env.dl.late != late_before || env.dl_scoreboard.late_drops != late_before)
      env.fail($sformatf("late DL vectors: %0d after the sounding symbol, %0d in the model and %0d dropped at the end",
                         late_before, env.dl.late, env.dl_scoreboard.late_drops));
    expect_live(abs_slot, abs_slot + 2);
  endtask

  // One UL vector in a DL symbol, which the array drops in a single cycle.
  // Its symbol stays open until the realignment and ends short.
  function void ul_drop_at(int abs_slot, int symbol, longint unsigned cycle);
    cm_ul_vector vector = new();
    env.ul_errors_allowed = 1'b1;
    vector.cycle = cycle;
    vector.tag.slot = SLOT_W'(env.slot_in_frame(abs_slot));
    vector.tag.symbol = SYMBOL_W'(symbol);
    vector.tag.subcarrier = '0;
    vector.tag.subband = '0;
    vector.last = 1'b0;
    env.channel_sample(0, vector.antenna);
    for (int p = 0; p < 4; p++) vector.port_tag[p] = vector.tag;
    env.ul_driver.add_vector(vector);
  endfunction

  function void limit_after(longint unsigned start, int abs_slot, int lead, int run, int waits);
    cm_model_timing running = env.model.timing;
    cm_model_timing ahead = new();
    ahead.scs30 = running.scs30;
    ahead.align(start, abs_slot);
    env.model.timing = ahead;
    env.cov_symbol = SYM_UL_SOUND;
    env.cg_symbol.sample();
    plan_sound_limit(abs_slot, 0, lead, run, waits);
    fork
      env.activate_trx(abs_slot);
    join_none
    env.model.timing = running;
  endfunction

  // Every subcarrier in order, subband 0 up to `run`, one vector of subband 1
  // and the rest in subband 2. The vector after the one of subband 1 comes a
  // cycle later, and the rest follow once the held DL vectors are through.
  function void plan_sound_limit(int abs_slot, int symbol, int lead, int run, int waits);
    int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
    int slot = env.slot_in_frame(abs_slot);
    cm_model_epoch epoch = env.model.epoch_of(abs_slot);
    longint unsigned symbol_begin = env.model.timing.symbol_start(abs_slot, symbol) + lead;
    longint unsigned resume = symbol_begin + 4 * run + 120;
    if (int'(epoch.cfg.n_subband) < waits + 2)
      env.fail($sformatf("%0d drain waits need %0d subbands", waits, waits + 2));
    foreach (env.run_index[s]) env.run_index[s] = 0;
    for (int i = 0; i < n_sc; i++) begin
      cm_ul_vector vector = new();
      int subband = (i < run) ? 0 : (i <= run + waits) ? i - run + 1 : waits + 1;
      if (i <= run) vector.cycle = symbol_begin + 4 * i;
      else if (i <= run + waits) vector.cycle = symbol_begin + 4 * run + (i - run);
      else vector.cycle = resume + 4 * (i - run - waits - 1);
      vector.tag.slot = SLOT_W'(slot);
      vector.tag.symbol = SYMBOL_W'(symbol);
      vector.tag.subcarrier = SUBCARRIER_W'(i);
      vector.tag.subband = SUBBAND_W'(subband);
      vector.last = (i == n_sc - 1);
      env.channel_sample(subband, vector.antenna);
      env.run_index[subband]++;
      for (int p = 0; p < 4; p++) vector.port_tag[p] = vector.tag;
      env.ul_driver.add_vector(vector);
      if (env.planned.exists(abs_slot)) env.planned[abs_slot]++;
      else env.planned[abs_slot] = 1;
    end
  endfunction

  // As occasion_after, with the jumping sounding symbol
  function void jumps_after(longint unsigned start, int abs_slot);
    cm_model_timing running = env.model.timing;
    cm_model_timing ahead = new();
    ahead.scs30 = running.scs30;
    ahead.align(start, abs_slot);
    env.model.timing = ahead;
    env.cov_symbol = SYM_UL_SOUND;
    env.cg_symbol.sample();
    plan_sound_jumps(abs_slot, 0);
    fork
      env.activate_trx(abs_slot);
    join_none
    env.model.timing = running;
  endfunction

  // Subcarriers 0 to 3, the first two of subband 1, then subband 2 on to the
  // end of the symbol. The first vector after each jump fails the tag check.
  // Every vector that reaches the array finds the one before it still in its
  // 4-cycle update, so a UL vector is offered at every boundary. The vectors
  // after the one that waits start in time to keep a few in the elastic
  // buffer when the wait ends, and never fill it.
  function void plan_sound_jumps(int abs_slot, int symbol);
    int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
    int slot = env.slot_in_frame(abs_slot);
    cm_model_epoch epoch = env.model.epoch_of(abs_slot);
    int n_subband = int'(epoch.cfg.n_subband);
    int n_ant = n_ant_build;
    int drain_cycles = (n_ant * (n_ant + 1) / 2 + 15) / 16 + 1;
    longint unsigned symbol_begin = env.model.timing.symbol_start(abs_slot, symbol) + env.settings.lead;
    longint unsigned resume = symbol_begin + 24;
    int first[SUBBAND_MAX];
    int order[$];
    longint unsigned when[$];

    if (n_subband < 3) env.fail("the drain wait needs three subbands");
    foreach (first[s]) first[s] = n_sc;
    for (int i = n_sc - 1; i >= 0; i--) first[env.model.subband_of(i, n_subband)] = i;
    if (resume < symbol_begin + 3 + drain_cycles) resume = symbol_begin + 3 + drain_cycles;

    // subcarrier order and port 0 cycles
    for (int i = 0; i < 4; i++) begin
      order.push_back(i);
      when.push_back(symbol_begin + 4 * i);
    end
    order.push_back(first[1]);
    when.push_back(symbol_begin + 13);
    order.push_back(first[1] + 1);
    when.push_back(symbol_begin + 16);
    order.push_back(first[2]);
    when.push_back(symbol_begin + 17);
    order.push_back(first[2] + 1);
    when.push_back(symbol_begin + 20);
    for (int i = first[2] + 2; i < n_sc; i++) begin
      order.push_back(i);
      when.push_back(resume + 4 * (i - first[2] - 2));
    end

    foreach (env.run_index[s]) env.run_index[s] = 0;
    foreach (order[k]) begin
      cm_ul_vector vector = new();
      int subcarrier = order[k];
      int subband = env.model.subband_of(subcarrier, n_subband);
      bit jump = subcarrier == first[1] || subcarrier == first[2];
      vector.cycle = when[k];
      vector.tag.slot = SLOT_W'(slot);
      vector.tag.symbol = SYMBOL_W'(symbol);
      vector.tag.subcarrier = SUBCARRIER_W'(subcarrier);
      vector.tag.subband = SUBBAND_W'(subband);
      vector.last = (subcarrier == n_sc - 1);
      env.channel_sample(subband, vector.antenna);
      env.run_index[subband]++;
      for (int p = 0; p < 4; p++) vector.port_tag[p] = vector.tag;
      if (jump) vector.error = UL_ERR_SUBCARRIER;
      env.ul_driver.add_vector(vector);
      if (jump) continue;
      if (env.planned.exists(abs_slot)) env.planned[abs_slot]++;
      else env.planned[abs_slot] = 1;
    end
  endfunction
