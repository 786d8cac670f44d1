// ---------------------------------------------------------------------------
// TESTS
// ---------------------------------------------------------------------------
class cm_trx_test;
  cm_trx_env env;
  string name;
  string seed_name;

  int n_ant_build;

  function new(virtual cm_sys_if sys, virtual cm_ul_if ul, virtual cm_beam_if beam, virtual cm_apb_if apb_if,
               virtual cm_axi_wr_if axi_if, virtual cm_dl_in_if dl_in, virtual cm_dl_out_if dl_out,
               int n_ant_build = 64);
    this.n_ant_build = n_ant_build;
    if (!$value$plusargs("TEST=%s", name)) name = "trx_dl_random_ready";
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "amber";
    env = new(sys, ul, beam, apb_if, axi_if, dl_in, dl_out, n_ant_build, cm_tb_rng::hash_name(seed_name));
  endfunction

  task run();
    bit pass;
    $display("test %s, seed %s, TRX build of %0d antennas", name, seed_name, n_ant_build);
    env.start_trx();
    env.hardware_reset(10);
    env.dl.reset();
    env.dl.cal.reset();
    env.wait_cycles(5);
    env.tdd_pattern();
    case (name)
      "trx_dl_random_ready": random_ready();
      "trx_dl_port_stalls": port_stalls();
      "trx_dl_errors": dl_errors();
      "trx_dl_overflow": overflow();
      "trx_dl_long_stall": long_stall();
      "trx_cal_commit": cal_commit();
      "trx_cal_strobe": cal_strobe();
      "trx_disable_edge": disable_edge();
      "trx_switch_hold": switch_hold();
      "trx_reset_hw": reset_hardware();
      "trx_reset_soft": reset_soft();
      "trx_r3_d4_alternate": r3_alternate();
      "trx_r3_d_lowered": r3_lowered();
      "trx_r5_single_ue": r5_single_ue();
      "trx_r7_soft_reset_split": r7_split();
      "trx_realign_early_dl": realign_dl(1'b1);
      "trx_realign_late_dl": realign_dl(1'b0);
      "trx_dl_drain_wait": dl_drain_wait();
      "trx_dl_drain_limit": dl_drain_limit(1'b0);
      "trx_dl_drain_past": dl_drain_limit(1'b1);
      "trx_long_disable_soft_reset": long_disable(1'b1);
      "trx_long_disable_no_soft_reset": long_disable(1'b0);
      "trx_track_deadline_advance7": track_deadline_limit(7);
      "trx_track_deadline_advance8": track_deadline_limit(8);
      default: env.fail($sformatf("unknown test %s", name));
    endcase
    sample_ready_modes();
    env.finish_trx(name, pass);
    if (env.checks == 0) pass = 1'b0;
    if (pass) $display("TEST PASSED %s checks=%0d", name, env.checks);
    else begin
      $display("TEST FAILED %s errors=%0d", name,
               env.failures + env.scoreboard.mismatches + env.dl_scoreboard.mismatches + env.beam_monitor.hold_errors);
      $fatal(1, "%s failed", name);
    end
  endtask

  // ---------------------------------------------------------------------------
  // BUILDING BLOCKS
  // ---------------------------------------------------------------------------
  // Occasion in slot 0, live from slot 2, and UL data in the last symbols of
  // slot 1, which run beside the first DL symbols of slot 2
  task live_set(bit own_channel = 1'b0);
    if (!own_channel) env.new_channel();
    env.start_traffic_trx();
    env.occasion_trx(0, 3);
    env.plan_data(1, 12);
    env.plan_data(1, 13);
  endtask

  function cm_sound_set set_of(int abs_slot);
    foreach (env.sound.sets[i]) if (env.sound.sets[i].occasion == abs_slot) return env.sound.sets[i];
    return null;
  endfunction

  function void expect_live(int occasion_slot, int live_slot, bit deadline = 1'b0);
    cm_sound_set set = set_of(occasion_slot);
    env.checks++;
    if (set == null) env.fail($sformatf("no set of occasion %0d", occasion_slot));
    else if (set.live_slot != live_slot || set.deadline != deadline)
      env.fail($sformatf("model puts occasion %0d live at slot %0d with deadline %0b, the rules give %0d and %0b",
                         occasion_slot, set.live_slot, set.deadline, live_slot, deadline));
  endfunction

  function void ready_mode(cm_ready_mode_e mode);
    foreach (env.dl_out.mode[p]) env.dl_out.mode[p] = mode;
  endfunction

  // Sampled after the test, so that tests on the default pattern count too
  function void sample_ready_modes();
    for (int p = 0; p < env.dl_out.n_port_used; p++) begin
      env.cov_dl_ready = int'(env.dl_out.mode[p]);
      env.cg_dl_ready.sample();
    end
  endfunction

  // Soft reset with its access phase in cycle reset_at. The UL probe and the
  // DL beat that waits on s_dl must both be taken in the first cycle after
  // the reset in which tready is high again.
  task soft_reset_at(longint unsigned reset_at);
    longint unsigned access;
    longint unsigned ul_ready_at = 0;
    longint unsigned dl_taken_at = 0;
    int guard = 0;
    logic error;
    env.apb.write_at(reset_at, REG_CTRL, 32'h3, error);
    access = env.apb.last_access;
    if (access != reset_at) env.fail($sformatf("soft reset access phase in cycle %0d, wanted %0d", access, reset_at));
    env.ul_monitor.enabled = 0;
    env.dl_monitor.enabled = 0;
    env.generation++;
    env.sound.soft_reset(env.sys.cycle);
    env.soft_reset_catch_up(access + 1);
    env.cut(access, access + 2);
    env.wait_cycles(1);
    env.dl_scoreboard.cut(access + 2, 1'b0, env.dl_out.in_progress());
    env.cov_reset_kind = 3;
    env.cg_reset.sample();

    while (env.dl_driver.vif.tready !== 1'b0 && guard++ < 100) env.wait_cycles(1);
    if (guard >= 100) env.fail("s_dl_tready did not fall in soft reset");
    env.dl.reset();
    env.dl_monitor.enabled = 1;
    fork
      env.wait_soft_reset_end();
      begin
        // the DL source keeps a beat on the port through the reset
        guard = 0;
        while (guard++ < 2000 && (ul_ready_at == 0 || dl_taken_at == 0)) begin
          env.wait_cycles(1);
          if (ul_ready_at == 0 && env.ul_driver.vif.tready[0] === 1'b1) ul_ready_at = env.sys.cycle;
          if (dl_taken_at == 0 && env.dl_driver.vif.tvalid === 1'b1 && env.dl_driver.vif.tready === 1'b1)
            dl_taken_at = env.sys.cycle;
        end
      end
    join
    env.dl_checks++;
    if (env.dl_driver.pending() == 0 && dl_taken_at == 0) env.fail("no DL beat waited through the soft reset");
    else if (dl_taken_at != ul_ready_at)
      env.fail($sformatf("after the soft reset UL tready rose in cycle %0d and the waiting DL beat was taken in %0d",
                         ul_ready_at, dl_taken_at));
    else $display("soft reset from cycle %0d: UL tready and the first DL take in cycle %0d", access + 1, dl_taken_at);
  endtask

  // ---------------------------------------------------------------------------
  // DL TRAFFIC AND BACKPRESSURE
  // ---------------------------------------------------------------------------
  // Six DL symbols of slot 2, every port with its own random tready
  task random_ready();
    ready_mode(READY_RANDOM);
    live_set();
    env.plan_dl_symbols(2, 0, 6);
    env.wait_for_slot(2);
    env.drain_trx();
  endtask

  // Short random stalls on every port, and one stall of the absorbed length
  // on each port in turn, in DL symbols 1 to 4 of slot 2
  task port_stalls();
    ready_mode(READY_STALLS);
    env.dl_out.stall_length = 40;
    env.dl_out.stall_gap = 800;
    live_set();
    env.plan_dl_symbols(2, 0, 6);
    for (int p = 0; p < env.dl_out.n_port_used; p++) begin
      env.dl_out.stall_from[p]  = env.dl.symbol_start(2, p + 1) + 300;
      env.dl_out.stall_until[p] = env.dl_out.stall_from[p] + DL_STALL_ABSORBED;
    end
    env.wait_for_slot(2);
    env.drain_trx();
    for (int p = 0; p < env.dl_out.n_port_used; p++) begin
      env.dl_checks++;
      if (env.dl_out.stall_cycles[p] < DL_STALL_ABSORBED - 8)
        env.fail($sformatf("DL port %0d stalled a vector for %0d cycles only", p, env.dl_out.stall_cycles[p]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // DL ERRORS
  // ---------------------------------------------------------------------------
  // One error kind per DL symbol of slot 2, clean symbols around them, and DL
  // vectors in an idle and in a UL symbol of slot 3. The alarm counters are
  // read after every symbol.
  task dl_errors();
    cm_dl_error_e kinds[$] = '{DL_ERR_SLOT, DL_ERR_SYMBOL, DL_ERR_SUBCARRIER, DL_ERR_RANGE, DL_ERR_LAST,
                               DL_ERR_SUBBAND, DL_ERR_SHORT_SYMBOL};
    int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
    live_set();
    env.plan_dl_symbol(2, 0);
    foreach (kinds[k]) begin
      int at = env.rng.range(n_sc / 4 + 8, n_sc - 40);
      env.plan_dl_symbol(2, k + 1, kinds[k], at);
      $display("DL error %s at vector %0d of DL symbol %0d", kinds[k].name(), at, k + 1);
    end
    env.plan_dl_symbol(2, kinds.size() + 1);
    env.plan_dl_symbol(3, 0);
    env.plan_dl_symbol(3, 10, DL_ERR_SYMBOL_TYPE);
    env.plan_dl_symbol(3, 11, DL_ERR_SYMBOL_TYPE);
    env.plan_dl_symbol(3, 12, DL_ERR_SYMBOL_TYPE);
    for (int y = 1; y <= kinds.size() + 1; y++) begin
      env.wait_until(env.dl.symbol_start(2, y + 1) + 200);
      env.check_dl_counters($sformatf("after DL symbol %0d: ", y));
    end
    env.wait_until(env.dl.symbol_start(3, 1) + 200);
    env.check_dl_counters("after DL slot 3 symbol 0: ");
    env.wait_until(env.dl.symbol_start(3, 13) + 200);
    env.drain_trx();
    if (env.dl.events[DL_EVENT_SCHED_DROP] != 3 * n_sc)
      env.fail($sformatf("the model drops %0d DL vectors of symbols not of type DL, the stimulus sent %0d",
                         env.dl.events[DL_EVENT_SCHED_DROP], 3 * n_sc));
  endtask

  // One port stalled for 2,000 cycles at one DL vector every 4 cycles and no
  // UL traffic nearby, so every vector reaches the output buffer 13 cycles
  // after its take: 130 are held, later ones dropped and counted
  task overflow();
    int port = (env.dl_out.n_port_used > 2) ? 2 : 0;
    env.cov_dl_error = DL_ERR_OVERFLOW;
    env.cg_dl_error.sample();
    env.dl_scoreboard.egress_capacity = DL_EGRESS_HELD;
    live_set();
    env.plan_dl_symbols(2, 2, 2);
    env.dl_out.stall_from[port]  = env.dl.symbol_start(2, 2) + 200;
    env.dl_out.stall_until[port] = env.dl_out.stall_from[port] + 2000;
    env.wait_for_slot(2);
    env.drain_trx();
    if (env.dl_scoreboard.egress_drops == 0) env.fail("the stall dropped no DL vector");
  endtask

  // Port 2 stalled for 40,000 cycles from DL symbol 2 of slot 2 into symbol
  // 5, so the oldest held vector is more than 2^15 cycles past its due cycle
  // when the stall ends. Symbols 2 to 7 have no UL traffic beside them.
  task long_stall();
    int port = (env.dl_out.n_port_used > 2) ? 2 : 0;
    longint unsigned stall_from;
    longint unsigned stall_until;
    int backlog = 0;
    int first = -1;
    int recovered = -1;
    int on_time_after = 0;
    env.dl_scoreboard.egress_capacity = DL_EGRESS_HELD;
    env.dl_scoreboard.keep_record = 1'b1;
    live_set();
    env.plan_dl_symbols(2, 2, 6);
    stall_from = env.dl.symbol_start(2, 2) + 200;
    stall_until = stall_from + DL_LONG_STALL;
    env.dl_out.stall_from[port] = stall_from;
    env.dl_out.stall_until[port] = stall_until;
    env.wait_for_slot(2);
    env.drain_trx();
    $display("trx_dl_long_stall: port %0d tready low in cycles %0d to %0d, %0d vectors predicted dropped", port,
             stall_from, stall_until - 1, env.dl_scoreboard.egress_drops);
    if (env.dl_scoreboard.egress_drops == 0) env.fail("the stall dropped no DL vector");

    // backlog, one vector a cycle from the first ready cycle
    foreach (env.dl_scoreboard.record_complete[i]) begin
      if (env.dl_scoreboard.record_arrival[i] >= stall_until || env.dl_scoreboard.record_complete[i] < stall_until) continue;
      if (first < 0) first = i;
      if (i != first + backlog || env.dl_scoreboard.record_complete[i] != stall_until + backlog)
        env.fail($sformatf("held DL vector %0d of the backlog completed in cycle %0d, expected %0d", backlog,
                           env.dl_scoreboard.record_complete[i], stall_until + backlog));
      backlog++;
    end
    env.dl_checks++;
    if (backlog != DL_EGRESS_HELD)
      env.fail($sformatf("%0d DL vectors held through the stall left after it, expected %0d", backlog, DL_EGRESS_HELD));

    // fixed latency again once the backlog is gone
    foreach (env.dl_scoreboard.record_complete[i]) begin
      if (env.dl_scoreboard.record_arrival[i] < stall_until) continue;
      if (recovered < 0 && env.dl_scoreboard.record_presented[i] == env.dl_scoreboard.record_due[i]) recovered = i;
      if (recovered >= 0) begin
        if (env.dl_scoreboard.record_presented[i] != env.dl_scoreboard.record_due[i])
          env.fail($sformatf("DL vector presented in cycle %0d after the recovery, due in %0d",
                             env.dl_scoreboard.record_presented[i], env.dl_scoreboard.record_due[i]));
        else on_time_after++;
      end
    end
    env.dl_checks++;
    if (recovered < 0 || on_time_after < SUBCARRIERS_PER_PRB * env.settings.n_prb)
      env.fail($sformatf("only %0d DL vectors presented in their due cycle after the stall", on_time_after));
    else
      $display("trx_dl_long_stall: %0d held vectors left in cycles %0d to %0d, fixed latency from cycle %0d, %0d vectors on time after it",
               backlog, stall_until, stall_until + backlog - 1, env.dl_scoreboard.record_presented[recovered],
               on_time_after);
  endtask

  // ---------------------------------------------------------------------------
  // REALIGNMENT WITH DL TRAFFIC
  // ---------------------------------------------------------------------------
  // A frame pulse at a small offset cuts a DL symbol at the contract rate, and
  // the new frame starts with a UL sounding symbol. DL_ADVANCE is 0, so the
  // hold has a lead of pulse_offset + 1 cycles only. The cut symbol ends in a
  // burst that fills the DL ingress, and the source stops it when the pulse
  // comes. The sounding vectors arrive from the frame start at one every 4
  // cycles without skew, which keeps a UL vector offered at every operation
  // boundary until the symbol ends, so the DL vectors still in the ingress
  // wait that long. Early: the pulse cuts DL symbol 5 of slot 2, which carries
  // the weights of slot 0. Late: it cuts DL symbol 2 of slot 0 (zero weights),
  // and the sounding symbol of the restarted slot 0 gives the set of slot 2.
  task realign_dl(bit early);
    int offset = early ? 2 : 4;
    int abs_slot;
    int cut_slot = early ? 2 : 0;
    int cut_symbol = early ? 5 : 2;
    int late_before;
    longint unsigned start;
    longint unsigned pulse;
    longint unsigned sound_end;
    void'($value$plusargs("PULSE_OFFSET=%d", offset));
    env.dl_advance = 0;
    env.settings.pulse_offset = offset;
    env.settings.lead = 0;
    env.settings.bursts = 1'b0;
    env.settings.skew_max = 0;
    foreach (env.settings.symbol_table[s, y])
      env.settings.symbol_table[s][y] = (s == 0 && y == 0) ? SYM_UL_SOUND : (s == 1 && y >= 12) ? SYM_UL_DATA : SYM_DL;
    env.new_channel();
    env.start_traffic_trx();
    if (early) begin
      env.occasion_trx(0, 0);
      env.plan_data(1, 12);
      env.plan_data(1, 13);
      env.plan_dl_symbol(2, 4);
    end

    // the cut symbol and the pulse
    start = env.dl.symbol_start(cut_slot, cut_symbol) + env.dl_lead + env.dl_spacing * 150;
    pulse = start - offset - PULSE_TO_FRAME;
    env.plan_dl_cut(cut_slot, cut_symbol, pulse + 4);
    env.pulse_gen.schedule(pulse);
    if (env.model.timing.pulse_is_late(start) == early) env.fail("pulse case set up wrongly");
    abs_slot = early ? env.model.timing.abs_slot_at(start) + 1 : 0;
    env.occasion_after(start, abs_slot, 0);
    env.wait_until(pulse);
    env.dl_driver.flush();
    env.realign_at(start, abs_slot, early);
    sound_end = env.model.timing.symbol_start(abs_slot, 1);
    $display("%s: pulse in cycle %0d at offset %0d, frame start %0d in absolute slot %0d, sounding to cycle %0d",
             name, pulse, offset, start, abs_slot, sound_end);

    // DL symbol 1 loses its first 129 cycles to the hold, so traffic resumes in symbol 2
    if (early) begin
      env.plan_dl_symbol(abs_slot, 2);
    end else begin
      env.plan_data(1, 12);
      env.plan_data(1, 13);
      env.plan_dl_symbols(2, 0, 2);
    end

    // every DL vector left behind the sounding vectors has reached DL egress
    env.wait_until(sound_end + DL_HOLD_AFTER + 64);
    late_before = env.dl.late;
    env.check_dl_counters("after the sounding symbol: ");
    env.dl_checks++;
    if (late_before == 0) env.fail("no DL vector was left behind the sounding vectors");
    else $display("%s: the model has %0d DL vectors too late for their due cycle", name, late_before);

    // the occasion after the realignment closes and the model runs it
    if (early) env.wait_until(env.model.timing.slot_start(abs_slot + 1) + SOUND_CLOSE_GUARD + 100);
    else env.wait_for_slot(2);
    env.drain_trx();
    env.dl_checks++;
    if (env.dl.late != late_before || env.dl_scoreboard.late_drops != late_before)
      env.fail($sformatf("late DL vectors: %0d after the sounding symbol, %0d in the model and %0d dropped at the end",
                         late_before, env.dl.late, env.dl_scoreboard.late_drops));
    if (early) expect_live(abs_slot, abs_slot + 2);
    else expect_live(0, 2);
  endtask

  // ---------------------------------------------------------------------------
  // CALIBRATION
  // ---------------------------------------------------------------------------
  // A new calibration table and DL shift written and committed in DL symbol
  // 4 of slot 2 while DL traffic runs. Slot 2 keeps the old table to its end
  // and slot 3 uses the new one from its first vector.
  task cal_commit();
    logic [CPX_W-1:0] values[$];
    cm_model_epoch epoch;
    int first;
    live_set();
    env.plan_dl_symbols(2, 0, SYMBOLS_PER_SLOT);
    env.plan_dl_symbols(3, 0, 3);
    env.wait_until(env.dl.symbol_start(2, 4));
    for (int i = 0; i < SUBBAND_MAX * 64; i++) values.push_back(env.random_cal());
    env.write_cal(0, 0, values, 1'b1);
    env.settings.cfg.dl_shift = 3'd3;
    env.write_shadow_trx();
    env.request_commit();
    epoch = env.settings_epoch();
    first = env.commit_trx(env.apb.last_access, epoch);
    $display("calibration and DL shift 3 committed from slot %0d, write done in cycle %0d", first,
             env.apb.last_access);
    env.checks++;
    if (first != 3) env.fail($sformatf("the commit falls in slot %0d, the test wants 3", first));
    env.wait_until(env.dl.slot_start(3) + 4);
    env.expect_read(REG_COMMIT, 32'h0, 32'h1, "COMMIT.REQUEST after the DL boundary");
    env.drain_trx();
  endtask

  // Every entry written with all byte strobes and random values while the
  // block is disabled, then the entries of subband 0 written again with the
  // strobes 0x0, 0x1, 0x3, 0x8 and 0xC on antennas 0 to 4 and random ones on
  // the rest. The set of one subband goes live at slot 2, whose DL symbols
  // use that table. In DL symbol 4 of slot 2 the entries are written again
  // with random strobes and committed from slot 3, whose first DL symbols
  // use the new table.
  task cal_strobe();
    logic [CPX_W-1:0] values[$];
    cm_model_epoch epoch;
    int first;
    int kept;
    env.settings.cfg.n_subband = 3'd1;
    for (int i = 0; i < SUBBAND_MAX * 64; i++) values.push_back(env.random_cal());
    env.write_cal(0, 0, values, 1'b0);
    write_cal_strobes(1'b1, kept);
    env.dl.cal.follow();
    $display("calibration of subband 0 written again with byte strobes, %0d of %0d antennas keep a byte", kept,
             n_ant_build);

    live_set();
    env.plan_dl_symbols(2, 0, SYMBOLS_PER_SLOT);
    env.plan_dl_symbols(3, 0, 3);
    env.wait_until(env.dl.symbol_start(2, 4));
    write_cal_strobes(1'b0, kept);
    env.request_commit();
    epoch = env.settings_epoch();
    first = env.commit_trx(env.apb.last_access, epoch);
    $display("calibration with random byte strobes committed from slot %0d, %0d antennas keep a byte", first, kept);
    env.checks++;
    if (first != 3) env.fail($sformatf("the commit falls in slot %0d, the test wants 3", first));
    env.drain_trx();
  endtask

  // CAL_DATA writes of random values over the entries of subband 0, with the
  // directed strobes first when asked. Counts the antennas of the build whose
  // entry keeps an old byte that differs from the new value, which a write
  // that cleared the low lanes would get wrong.
  task write_cal_strobes(bit directed, output int kept);
    logic [3:0] fixed[5] = '{4'h0, 4'h1, 4'h3, 4'h8, 4'hC};
    logic [31:0] unused;
    logic error;
    kept = 0;
    env.write_reg(REG_CAL_INDEX, 32'h0);
    env.dl.cal.set_index(0, 0);
    for (int a = 0; a < 64; a++) begin
      logic [CPX_W-1:0] value = env.random_cal();
      logic [CPX_W-1:0] old = env.dl.cal.shadow[0][a];
      logic [3:0] strobe = (directed && a < 5) ? fixed[a] : 4'(env.rng.below(16));
      env.apb.access(1'b1, REG_CAL_DATA, value, strobe, unused, error);
      if (error) env.fail($sformatf("CAL_DATA write with strobes %h refused", strobe));
      env.dl.cal.write(value, strobe);
      if (a < n_ant_build)
        for (int b = 0; b < 4; b++)
          if (!strobe[b] && old[8*b+:8] != value[8*b+:8]) begin
            kept++;
            break;
          end
    end
    env.checks++;
    if (kept == 0) env.fail("no antenna of the build keeps a byte that the new value would change");
  endtask

  // ---------------------------------------------------------------------------
  // SWITCH POINTS AND THE HOLD
  // ---------------------------------------------------------------------------
  // UL data and DL at full rate side by side at both switch points, and DL
  // symbol 0 of slot 4 under the UL sounding symbol of the special slot. Its
  // vectors wait for the hold to end, and those taken after their symbol
  // fail the position check.
  task switch_hold();
    env.settings.bursts = 1'b1;
    live_set();
    env.plan_data(3, 11);
    env.occasion_trx(3, 12);
    env.plan_data(3, 13);
    env.plan_dl_symbols(2, 0, 2);
    env.plan_dl_symbols(3, 8, 2);
    env.plan_dl_symbols(4, 0, 3);
    env.wait_for_slot(4);
    env.drain_trx();
    env.dl_checks++;
    if (env.dl_monitor.hold_cycles < 2 * SYM_NORMAL_30K)
      env.fail($sformatf("only %0d cycles of hold were checked", env.dl_monitor.hold_cycles));
    if (env.dl.events[DL_EVENT_TAG] == 0) env.fail("no DL vector waited past its symbol in the hold");
  endtask

  // ---------------------------------------------------------------------------
  // RESETS
  // ---------------------------------------------------------------------------
  // Hardware reset in DL symbol 1 of slot 2. The beat on s_dl is not taken in
  // the first cycle after the release nor while the block is disabled, and
  // after the next enable it fails the position check. DL symbols 8 and 9 of
  // slot 0 on the new alignment then run on zero weights.
  task reset_hardware();
    longint unsigned reset_at;
    longint unsigned release_at;
    longint unsigned enable_at;
    logic [31:0] value;
    logic error;
    env.dl_scoreboard.min_nonzero_percent = 40;
    env.ul_errors_allowed = 1'b1;
    live_set();
    env.plan_dl_symbols(2, 0, 3);
    reset_at = env.dl.symbol_start(2, 1) + 600;
    env.wait_until(reset_at);
    env.cov_reset_kind = 2;
    env.cg_reset.sample();

    env.sys.rst_n <= 1'b0;
    env.ul_monitor.enabled = 1'b0;
    env.dl_monitor.enabled = 1'b0;
    env.ul_driver.flush();
    env.dl_driver.flush();
    // one more DL beat, offered through the reset whatever the driver held
    begin
      cm_dl_beat probe = new();
      probe.cycle = env.sys.cycle;
      probe.data = env.random_layers();
      probe.tag = '0;
      probe.tag.slot = SLOT_W'(2);
      probe.tag.symbol = SYMBOL_W'(1);
      probe.last = 1'b0;
      env.dl_driver.add(probe);
    end
    env.cut(reset_at, reset_at);
    env.generation++;
    env.wait_cycles(1);
    env.dl_scoreboard.cut(reset_at, 1'b1, env.dl_out.in_progress());
    env.dl_out.hardware_reset();
    env.model.reset();
    env.model.weights.reset();
    env.model.epochs.delete();
    env.model.last_commit_valid = 1'b0;
    env.model.timing.aligned = 1'b0;
    env.sound.hardware_reset(env.sys.cycle);
    env.dl.reset();
    env.dl.cal.reset();
    release_at = reset_at + 8;
    env.ul_driver.probe_timing = env.model.timing;
    env.ul_driver.probe_at = release_at + 1;
    env.wait_until(release_at);
    env.sys.rst_n <= 1'b1;

    fork
      env.apb.access(1'b0, REG_ID, 32'h0, 4'h0, value, error, 1'b1);
      env.check_probe_refused(release_at + 1);
    join
    env.dl_checks++;
    if (env.dl_driver.pending() == 0) env.fail("no DL beat waited through the hardware reset");
    if (value !== ID_VALUE || error !== 1'b0)
      env.fail($sformatf("ID read right after reset gave %h, error %b", value, error));
    env.model.clear_counts();
    env.dl.clear_counts();
    env.expect_read(REG_CTRL, 32'h0, 32'h3, "CTRL after reset");
    env.wait_cycles(50);
    if (env.dl_driver.pending() == 0) env.fail("a DL beat was taken while the block was disabled");

    // the held beat is taken once the block is enabled, before any frame pulse
    env.dl_monitor.enabled = 1'b1;
    for (int y = 8; y <= 9; y++) env.settings.symbol_table[0][y] = SYM_DL;
    env.bring_up_trx();
    enable_at = env.apb.last_access;
    env.wait_cycles(8);
    env.dl_checks++;
    if (env.dl_driver.last_taken <= enable_at || env.dl_driver.last_taken > enable_at + 4)
      env.fail($sformatf("the waiting DL beat was taken in cycle %0d, the enable access phase was in %0d",
                         env.dl_driver.last_taken, enable_at));
    env.align_frame(env.sys.cycle + 40);
    env.ul_monitor.enabled = 1'b1;
    env.plan_data(0, 6);
    env.plan_dl_symbol(0, 8);
    env.wait_for_slot(0);
    env.drain_trx();
  endtask

  // Soft reset in DL symbol 1 of slot 2, beside UL symbol 13 of slot 1,
  // while port 1 holds a presented vector across it. That vector still
  // leaves, nothing else of the symbol does, and the traffic that follows
  // runs on the same weights.
  task reset_soft();
    longint unsigned reset_at;
    env.ul_errors_allowed = 1'b1;
    live_set();
    env.plan_dl_symbols(2, 0, 4);
    reset_at = env.dl.symbol_start(2, 1) + 600;
    env.dl_out.stall_from[1]  = reset_at - 20;
    env.dl_out.stall_until[1] = reset_at + 200;
    env.wait_until(reset_at - 10);
    soft_reset_at(reset_at);
    env.expect_read(REG_CTRL, 32'h1, 32'h3, "CTRL after soft reset");
    env.drain_trx();
  endtask

  // ---------------------------------------------------------------------------
  // DESIGN REVIEW CASES
  // ---------------------------------------------------------------------------
  // Slot 4 of the R3 cases: DL in symbols 0 and 1, a guard, then UL data
  function void slot_dl_then_ul(int slot);
    for (int y = 0; y < SYMBOLS_PER_SLOT; y++)
      env.settings.symbol_table[slot][y] = (y < 2) ? SYM_DL : (y == 2) ? SYM_IDLE : SYM_UL_DATA;
  endfunction

  // R3: D = 4 with occasions in slots 0 and 2. Occasion 2 must not write
  // the bank of set 0, which waits for slot 4, so DL symbols 0 and 1 of slot
  // 4 and UL symbol 3 of slot 4 run on set 0 alone. Set 2 then goes live at
  // slot 6 in the model, which the run does not reach.
  task r3_alternate();
    foreach (env.settings.symbol_table[s, y])
      env.settings.symbol_table[s][y] = (s % 2 == 0 && s < 4 && y == 3) ? SYM_UL_SOUND : SYM_UL_DATA;
    slot_dl_then_ul(4);
    env.settings.cfg.d_delay  = 3'd4;
    env.settings.cfg.k_forget = 4'd1;
    env.new_channel();
    env.start_traffic_trx();
    env.occasion_trx(0, 3);
    env.new_channel();
    env.occasion_trx(2, 3);
    env.plan_data(3, 12);
    env.plan_data(3, 13);
    env.plan_data(4, 3);
    env.plan_dl_symbols(4, 0, 2);
    env.wait_for_slot(4);
    env.drain_trx();
    expect_live(0, 4);
    expect_live(2, 6);
  endtask

  // R3: D = 3 for the occasion in slot 0, then D = 2 committed from slot 1
  // for the occasion in slot 1, so both sets are due at slot 3. The newer
  // one waits for its bank until set 0 is live in both directions, misses
  // its deadline and goes live at slot 4.
  task r3_lowered();
    cm_model_epoch epoch;
    int first;
    foreach (env.settings.symbol_table[s, y])
      env.settings.symbol_table[s][y] = (s < 2 && y == 3) ? SYM_UL_SOUND : SYM_UL_DATA;
    slot_dl_then_ul(3);
    slot_dl_then_ul(4);
    env.settings.cfg.d_delay = 3'd3;
    env.new_channel();
    env.start_traffic_trx();
    env.occasion_trx(0, 3);
    env.settings.cfg.d_delay = 3'd2;
    env.write_shadow_trx();
    env.request_commit();
    epoch = env.settings_epoch();
    first = env.commit_trx(env.apb.last_access, epoch);
    $display("D = 2 from slot %0d", first);
    env.checks++;
    if (first != 1) env.fail($sformatf("the commit of D = 2 falls in slot %0d, the test wants 1", first));
    env.new_channel();
    env.occasion_trx(1, 3);
    env.plan_data(2, 12);
    env.plan_data(2, 13);
    env.plan_data(3, 3);
    env.plan_dl_symbols(3, 0, 2);
    env.plan_dl_symbols(4, 0, 2);
    env.wait_for_slot(3);
    env.drain_trx();
    expect_live(0, 3);
    expect_live(1, 4, 1'b1);
  endtask

  // R5: one UE with h_a = j^a and one layer. Besides the bit-exact
  // comparison, every DL vector seen is projected through the channel and
  // the gain is checked against N^(1/2) * 2^15 / 2^S, which conj(W) gives and W
  // would not.
  task r5_single_ue();
    real power_in = 0.0;
    real power_out = 0.0;
    real gain;
    real want;
    int vectors = 0;
    env.users = 1;
    env.noise_margin_db = 30.0;
    env.settings.cfg.n_beam = 5'd1;
    env.single_layer_qpsk = 1'b1;
    env.dl_scoreboard.keep_seen = 1'b1;
    foreach (env.h_re[s]) begin
      env.h_re[s] = new[1];
      env.h_im[s] = new[1];
      env.h_re[s][0] = new[n_ant_build];
      env.h_im[s][0] = new[n_ant_build];
      for (int a = 0; a < n_ant_build; a++) begin
        env.h_re[s][0][a] = (a % 4 == 0) ? 0.7071 : (a % 4 == 2) ? -0.7071 : 0.0;
        env.h_im[s][0][a] = (a % 4 == 1) ? 0.7071 : (a % 4 == 3) ? -0.7071 : 0.0;
      end
    end
    live_set(1'b1);
    env.plan_dl_symbols(2, 0, 4);
    env.wait_for_slot(2);
    env.drain_trx();

    // r = sum_a h_a x_a with h_a = j^a
    foreach (env.dl_scoreboard.seen_data[i]) begin
      logic [CPX_W-1:0] layer = env.dl_scoreboard.seen_layer[i];
      logic [DL_PORTS*BEAT_W-1:0] antennas = env.dl_scoreboard.seen_data[i];
      real r_re = 0.0;
      real r_im = 0.0;
      real s_re = real'($signed(layer[IQ_W-1:0]));
      real s_im = real'($signed(layer[CPX_W-1:IQ_W]));
      for (int a = 0; a < n_ant_build; a++) begin
        logic [CPX_W-1:0] x = CPX_W'(antennas >> (CPX_W * a));
        real x_re = real'($signed(x[IQ_W-1:0]));
        real x_im = real'($signed(x[CPX_W-1:IQ_W]));
        case (a % 4)
          0: begin r_re += x_re; r_im += x_im; end
          1: begin r_re -= x_im; r_im += x_re; end
          2: begin r_re -= x_re; r_im -= x_im; end
          default: begin r_re += x_im; r_im -= x_re; end
        endcase
      end
      power_in += s_re * s_re + s_im * s_im;
      power_out += r_re * r_re + r_im * r_im;
      vectors++;
    end
    want = $sqrt(real'(n_ant_build)) * 32768.0 / $pow(2.0, DL_PRECODE_SHIFT + int'(env.settings.cfg.dl_shift));
    env.dl_checks++;
    if (vectors < 100 || power_in == 0.0) begin
      env.fail($sformatf("R5: %0d DL vectors to project", vectors));
    end else begin
      gain = $sqrt(power_out / power_in);
      $display("R5: DL gain through h_a = j^a over %0d vectors is %0.3f, conj(W) gives %0.3f", vectors, gain, want);
      if (gain < want * 0.977 || gain > want * 1.002)
        env.fail($sformatf("R5: DL gain through the channel %0.3f, expected %0.3f within 0.2 dB", gain, want));
    end
  endtask

  // R7: soft reset after the set of occasion 0 went live in DL (DL boundary
  // of slot 2) and before UL reaches that boundary. The set must end live
  // in both directions, and the occasion in slot 2 must go live on time at
  // slot 4 in both.
  task r7_split();
    longint unsigned reset_at;
    for (int s = 2; s <= 4; s += 2)
      for (int y = 0; y < SYMBOLS_PER_SLOT; y++)
        env.settings.symbol_table[s][y] = (y < 2) ? SYM_DL : (y == 2) ? SYM_IDLE :
            (y == 3 && s == 2) ? SYM_UL_SOUND : SYM_UL_DATA;
    env.settings.symbol_table[3] = env.settings.symbol_table[1];
    env.ul_errors_allowed = 1'b1;
    env.new_channel();
    env.start_traffic_trx();
    env.occasion_trx(0, 3);
    env.plan_data(1, 12);
    env.plan_dl_symbols(2, 0, 2);
    reset_at = env.dl.symbol_start(2, 1) + 600;
    env.wait_until(reset_at - 10);
    soft_reset_at(reset_at);
    env.new_channel();
    env.occasion_trx(2, 3);
    env.plan_data(2, 4);
    env.plan_data(2, 5);
    env.plan_data(4, 4);
    env.plan_dl_symbols(4, 0, 2);
    env.wait_for_slot(4);
    env.drain_trx();
    expect_live(0, 2);
    expect_live(2, 4);
  endtask

  `include "cm_trx_long_disable.svh"
  `include "cm_trx_drain_wait.svh"
  `include "cm_trx_track_deadline.svh"
  `include "cm_trx_disable_edge.svh"
endclass
