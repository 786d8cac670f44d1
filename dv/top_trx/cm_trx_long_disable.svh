  // ---------------------------------------------------------------------------
  // LONG DISABLE
  // ---------------------------------------------------------------------------
  // DL symbol 3 of slot 2 ends in a burst that fills the DL ingress, and
  // CTRL.ENABLE is cleared just after its last take. The disable flushes the
  // held vectors and everything behind them as a soft reset does, and no DL
  // beat is taken while the block is disabled. After 2^16 + 32 cycles the
  // block is enabled on a new frame, with or without a soft reset written
  // while disabled, and DL symbols 8 and 9 of slot 0 run on the weights that
  // stayed live. No vector taken before the disable may be presented after
  // the enable, so no stale vector can leave with a wrapped age.
  task long_disable(bit soft_reset);
    localparam longint unsigned DISABLE_CYCLES = 65536 + 32;
    longint unsigned disable_at;
    longint unsigned enable_at;
    cm_dl_vector held[$];
    cm_model_epoch epoch;
    logic [31:0] value;
    logic error;
    int guard = 0;
    int stale_seen = 0;
    int taken_disabled = 0;
    int still_expected = 0;

    env.dl_scoreboard.keep_record = 1'b1;
    live_set();
    env.plan_dl_symbol(2, 2);
    plan_dl_burst_end(2, 3);

    // disable right after the burst
    while (env.dl_driver.pending() > 0 && env.sys.cycle < env.dl_driver.last_planned + 2000) env.wait_cycles(1);
    if (env.dl_driver.pending() > 0) env.fail("the DL burst was never taken");
    disable_at = env.sys.cycle + 3;
    fork
      stop_model_array(disable_at);
    join_none
    env.apb.write_at(disable_at, REG_CTRL, 32'h0, error);
    if (env.apb.last_access != disable_at)
      env.fail($sformatf("disable access phase in cycle %0d, wanted %0d", env.apb.last_access, disable_at));
    enable_at = disable_at + DISABLE_CYCLES;

    // the flush drops the vectors left in the ingress and those behind the array
    env.cut(disable_at, disable_at + 2);
    env.wait_until(disable_at + 2);
    env.dl_scoreboard.cut(disable_at + 2, 1'b0, env.dl_out.in_progress());
    held = env.dl.offered;
    env.sound.disable_flush(disable_at + 1);
    env.dl.reset();
    env.dl.array_free = '1;
    env.model.reset();
    env.dl_checks++;
    if (held.size() < DL_PLACES / 2)
      env.fail($sformatf("only %0d DL vectors were held in front of the array", held.size()));
    foreach (held[i]) begin
      foreach (env.dl_scoreboard.expected[k])
        if (env.dl_scoreboard.expected[k] == held[i])
          env.fail($sformatf("held %s is still expected at the output after the disable", held[i].describe()));
    end
    $display("%s: disable from cycle %0d, %0d DL vectors held in front of the array, taken in cycles %0d to %0d",
             name, disable_at + 1, held.size(), held[0].taken, held[$].taken);
    repeat (DL_LATENCY) begin
      @(posedge env.sys.clk);
      if (env.dl_driver.vif.tready !== 1'b0) taken_disabled++;
    end
    env.dl_checks++;
    if (taken_disabled != 0) env.fail($sformatf("s_dl_tready high in %0d cycles of the disable", taken_disabled));

    // nothing is left to leave but a vector that the flush may or may not have let out, and the flush has ended
    env.wait_until(disable_at + DL_LATENCY + 200);
    foreach (env.dl_scoreboard.expected[k]) if (!env.dl_scoreboard.expected[k].optional) still_expected++;
    env.dl_checks++;
    if (still_expected != 0) env.fail($sformatf("%0d DL vectors still expected during the disable", still_expected));
    env.check_dl_counters("during the disable: ");
    env.read_reg(REG_CTRL, value);
    env.dl_checks++;
    if (value[CTRL_SOFT_RESET] || value[CTRL_ENABLE])
      env.fail($sformatf("CTRL reads %h during the disable, after the flush", value));

    if (soft_reset) begin
      env.wait_until(disable_at + DISABLE_CYCLES / 2);
      env.apb.write(REG_CTRL, 32'h1 << CTRL_SOFT_RESET, error);
      if (error) env.fail("soft reset write refused");
      env.sound.soft_reset(env.apb.last_access + 1);
      env.dl.reset();
      env.dl.array_free = '1;
      env.model.reset();
      guard = 0;
      do begin
        env.read_reg(REG_CTRL, value);
      end while (value[CTRL_SOFT_RESET] && guard++ < 200);
      env.dl_checks++;
      if (value[CTRL_SOFT_RESET]) env.fail("the soft reset did not complete while the block was disabled");
    end

    // configuration of the new frame, written while disabled
    env.settings.symbol_table[0][3] = SYM_UL_DATA;
    for (int y = 8; y <= 9; y++) env.settings.symbol_table[0][y] = SYM_DL;
    env.write_static_trx();
    env.write_shadow_trx();
    env.request_commit();
    env.apb.write_at(enable_at, REG_CTRL, 32'h1 << CTRL_ENABLE, error);
    if (error || env.apb.last_access != enable_at)
      env.fail($sformatf("enable access phase in cycle %0d, wanted %0d", env.apb.last_access, enable_at));
    env.dl.array_free = enable_at + 1;

    // slot numbers restart with the new alignment, and the active banks stay live
    for (int s = 0; s < SUBBAND_MAX; s++) begin
      env.model.weights.live_slot[s].delete();
      env.model.weights.live_bank[s].delete();
      env.model.weights.live_slot[s].push_back(-1000000);
      env.model.weights.live_bank[s].push_back(env.model.weights.active[s]);
    end
    env.model.epochs.delete();
    env.model.last_commit_valid = 1'b0;
    epoch = env.settings_epoch();
    epoch.first_slot = -1000000;
    env.model.add_epoch(epoch);
    env.dl.cal.follow();
    env.realigned = 1'b1;
    env.align_frame(env.sys.cycle + 40);

    env.plan_dl_symbols(0, 8, 2);
    env.wait_for_slot(0);
    env.drain_trx();

    // no vector taken before the disable is presented after the enable
    foreach (env.dl_scoreboard.record_taken[k]) begin
      if (env.dl_scoreboard.record_taken[k] > disable_at + 1 || env.dl_scoreboard.record_presented[k] < enable_at)
        continue;
      env.fail($sformatf("stale DL vector taken in cycle %0d presented in cycle %0d",
                         env.dl_scoreboard.record_taken[k], env.dl_scoreboard.record_presented[k]));
      stale_seen++;
    end
    env.dl_checks++;
    if (env.dl.late != 0 || env.dl_scoreboard.late_drops != 0 || env.dl_scoreboard.egress_drops != 0)
      env.fail($sformatf("%0d DL vectors late in the model, %0d late and %0d overflow drops predicted", env.dl.late,
                         env.dl_scoreboard.late_drops, env.dl_scoreboard.egress_drops));
    $display("%s: %0d stale DL vectors presented after the enable", name, stale_seen);
  endtask

  // From disable_at + 1 the scheduler takes nothing. The model arbitrates two
  // cycles behind, so the stop is set once cycle disable_at has been decided.
  task stop_model_array(longint unsigned disable_at);
    env.wait_until(disable_at + 2);
    @(negedge env.sys.clk);
    if (env.dl.schedule_cycle != disable_at + 1)
      env.fail($sformatf("model arbitration at cycle %0d when the disable starts, expected %0d",
                         env.dl.schedule_cycle, disable_at + 1));
    env.dl.array_free = '1;
  endtask

  // A DL symbol at the contract rate whose last DL_CUT_BURST vectors are
  // offered back to back, which fills the DL ingress at its end
  function void plan_dl_burst_end(int abs_slot, int symbol);
    int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
    int slot = env.slot_in_frame(abs_slot);
    int burst_first = n_sc - DL_CUT_BURST;
    cm_model_epoch epoch = env.model.epoch_of(abs_slot);
    longint unsigned start = env.dl.symbol_start(abs_slot, symbol) + env.dl_lead;
    for (int i = 0; i < n_sc; i++) begin
      longint unsigned cycle = start + env.dl_spacing * ((i < burst_first) ? i : burst_first);
      if (i >= burst_first) cycle += i - burst_first;
      env.dl_driver.add(env.dl_beat(slot, symbol, i, n_sc, epoch, cycle));
    end
  endfunction
