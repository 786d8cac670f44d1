  // ---------------------------------------------------------------------------
  // DEADLINE WITH TRACKING AT THE DL LIMIT
  // ---------------------------------------------------------------------------
  // Subband 3 is silent in the first occasion, so its V valid flag stays
  // clear and the occasions run the jobs cccc, wwwc and wwww. With 4 cold and
  // 3 warm sweeps a warm job is the longer one, and only the four warm jobs
  // miss the DL boundary of their go-live slot, at DL_ADVANCE 8 and not at 7.
  localparam int LIMIT_ADVANCE = 8;  // first DL_ADVANCE at which four warm jobs are late
  localparam int LIMIT_SOUND_SYMBOL = 3;
  localparam int LIMIT_DL_SYMBOL = 5;
  localparam int LIMIT_SILENT_SUBBAND = 3;

  longint unsigned irq_rises[$];

  task watch_irq();
    logic previous = 1'b0;
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.irq === 1'b1 && previous !== 1'b1) irq_rises.push_back(env.sys.cycle);
      previous = env.sys.irq;
    end
  endtask

  // Jobs of an occasion in the model, one letter a subband (c cold, w warm,
  // l warm with tracking loss)
  function void expect_jobs(int occasion_slot, string kinds);
    cm_sound_set set = set_of(occasion_slot);
    string seen = "";
    env.checks++;
    if (set == null) begin
      env.fail($sformatf("no set of occasion %0d", occasion_slot));
      return;
    end
    foreach (set.jobs[j]) seen = {seen, set.jobs[j].warm ? (set.jobs[j].loss ? "l" : "w") : "c"};
    if (seen != kinds)
      env.fail($sformatf("occasion %0d: the model runs jobs %s, the tracking rules give %s", occasion_slot, seen, kinds));
    else $display("occasion %0d: jobs %s", occasion_slot, seen);
  endfunction

  // Go-live slots of both directions and the deadline, as the model has them
  function void expect_directions(int occasion_slot, int ul_slot, int dl_slot, bit deadline);
    cm_sound_set set = set_of(occasion_slot);
    env.checks++;
    if (set == null) begin
      env.fail($sformatf("no set of occasion %0d", occasion_slot));
      return;
    end
    $display("occasion %0d: complete in [%0d, %0d] cycles after the UL boundary into slot %0d, DL boundary of slot %0d at %0d",
             occasion_slot, set.done_early - env.model.timing.slot_start(occasion_slot + 1),
             set.done_late - env.model.timing.slot_start(occasion_slot + 1), occasion_slot + 1,
             occasion_slot + set.d_delay,
             env.dl.slot_start(occasion_slot + set.d_delay) - env.model.timing.slot_start(occasion_slot + 1));
    if (set.live_slot != ul_slot || set.live_slot != dl_slot || set.deadline != deadline)
      env.fail($sformatf(
               "model puts occasion %0d live at slot %0d in both directions with deadline %0b, the table gives %0d for UL, %0d for DL and %0b",
               occasion_slot, set.live_slot, set.deadline, ul_slot, dl_slot, deadline));
  endfunction

  // The old and the new set must differ, or DL vectors on the wrong one would
  // still compare equal
  function void expect_sets_differ(int older, int newer);
    cm_sound_set old_set = set_of(older);
    cm_sound_set new_set = set_of(newer);
    int differ = 0;
    env.checks++;
    if (old_set == null || new_set == null) return;
    foreach (new_set.jobs[j])
      if (j < old_set.jobs.size())
        foreach (new_set.jobs[j].weights[b, a])
          if (new_set.jobs[j].weights[b][a] != old_set.jobs[j].weights[b][a]) differ++;
    $display("occasion %0d differs from occasion %0d in %0d weights", newer, older, differ);
    if (differ == 0) env.fail($sformatf("occasions %0d and %0d give the same weights", older, newer));
  endfunction

  task track_deadline_limit(int advance);
    cm_sound_set late_set;
    longint unsigned boundary;
    bit late = (advance >= LIMIT_ADVANCE);
    if (n_ant_build != 64) env.fail("the DL deadline table is set at 64 antennas");

    // Configuration
    env.dl_advance = advance;
    env.settings.n_prb = PRB_MAX;
    env.settings.track_shadow = 1'b1;
    env.settings.cfg.track_en = 1'b1;
    env.settings.cfg.k_forget = 4'd3;
    env.settings.cfg.d_delay = 3'd2;
    env.settings.cfg.sweeps = 4'd4;
    env.settings.cfg.warm_sweeps = 2'd3;
    // A threshold of 0 never flags, so no lost job turns the next one cold
    // and changes the mix
    env.settings.cfg.capture_thr = '0;
    foreach (env.settings.symbol_table[s, y]) env.settings.symbol_table[s][y] = SYM_UL_DATA;
    for (int s = 0; s <= 4; s += 2) env.settings.symbol_table[s][LIMIT_SOUND_SYMBOL] = SYM_UL_SOUND;
    for (int s = 2; s <= 7; s++) env.settings.symbol_table[s][LIMIT_DL_SYMBOL] = SYM_DL;
    env.new_channel();
    env.start_traffic_trx();
    env.write_reg(REG_IRQ_ENABLE, 32'(1) << ALARM_DEADLINE);
    fork
      watch_irq();
    join_none

    // UL stimulus in time order
    env.silent[LIMIT_SILENT_SUBBAND] = 1'b1;
    env.occasion_trx(0, LIMIT_SOUND_SYMBOL);
    env.silent[LIMIT_SILENT_SUBBAND] = 1'b0;
    for (int s = 2; s <= 6; s += 2) begin
      env.plan_data(s - 1, SYMBOLS_PER_SLOT - 1);
      env.plan_data(s, 0);
      env.plan_data(s, 1);
      if (s <= 4) env.occasion_trx(s, LIMIT_SOUND_SYMBOL);
    end
    env.plan_data(7, 0);

    // DL stimulus
    env.plan_dl_symbol(2, LIMIT_DL_SYMBOL);
    for (int s = 4; s <= 7; s++) env.plan_dl_symbol(s, LIMIT_DL_SYMBOL);

    // Alarm counter on both sides of the DL boundary of slot 6
    boundary = env.dl.slot_start(6);
    env.wait_until(boundary - 400);
    env.check_alarm_counts("before the DL boundary of slot 6");
    env.wait_until(boundary + 400);
    env.check_alarm_counts("after the DL boundary of slot 6");

    env.wait_for_slot(8);
    env.drain_trx();

    // Job mix and go-live slots
    expect_jobs(0, "cccc");
    expect_jobs(2, "wwwc");
    expect_jobs(4, "wwww");
    env.checks++;
    if (set_of(0) == null || set_of(0).keep != 4'b1000) env.fail("the model does not keep subband 3 in occasion 0");
    expect_directions(0, 2, 2, 1'b0);
    expect_directions(2, 4, 4, 1'b0);
    expect_directions(4, late ? 7 : 6, late ? 7 : 6, late);
    expect_sets_differ(2, 4);
    env.check_set_timing();

    // Interrupt from the deadline alarm alone, one register behind the counter
    late_set = set_of(4);
    env.checks++;
    if (!late) begin
      if (irq_rises.size() != 0) env.fail($sformatf("irq rose in cycle %0d with no deadline due", irq_rises[0]));
    end else if (late_set != null) begin
      if (irq_rises.size() != 1)
        env.fail($sformatf("irq rose %0d times, the model expects once", irq_rises.size()));
      else if (irq_rises[0] < late_set.alarm_early + 2 || irq_rises[0] > late_set.alarm_late + 2)
        env.fail($sformatf("irq rose in cycle %0d, the model expects [%0d, %0d]", irq_rises[0],
                           late_set.alarm_early + 2, late_set.alarm_late + 2));
      else
        $display("irq rose in cycle %0d, %0d cycles after the DL boundary of slot 6", irq_rises[0],
                 irq_rises[0] - boundary);
    end
  endtask
