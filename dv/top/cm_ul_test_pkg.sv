// Uplink tests of the top level, each on the weights of its own sounding occasion.
package cm_ul_test_pkg;
  import cm_pkg::*;
  import cm_model_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_sound_pkg::*;
  import cm_sound_test_pkg::*;

  localparam int LIVE_SLOT = 2;  // first slot on the weights sounded in slot 0
  localparam int LONG_STALL = 40000;  // beam stall past half the 16-bit cycle range

  class cm_tb_test;
    cm_sound_env env;
    string name;
    string seed_name;
    int n_ant_build;
    int first_symbol;
    int symbols;
    int sound_symbol = 1;
    bit live_expected = 1'b1;  // the test sounds and its set must go live at LIVE_SLOT
    bit reports_checked = 1'b1;  // every report is compared in full with the model

    function new(virtual cm_sys_if sys, virtual cm_ul_if ul, virtual cm_beam_if beam, virtual cm_apb_if apb_if,
                 virtual cm_axi_wr_if axi_if, int n_ant_build);
      if (!$value$plusargs("TEST=%s", name)) name = "full_load";
      if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "amber";
      if (!$value$plusargs("FIRST_SYMBOL=%d", first_symbol)) first_symbol = 12;
      if (!$value$plusargs("SYMBOLS=%d", symbols)) symbols = 4;
      this.n_ant_build = n_ant_build;
      env = new(sys, ul, beam, apb_if, axi_if, n_ant_build, cm_tb_rng::hash_name(seed_name));
      env.settings.n_prb = PRB_MAX;
    endfunction

    task run();
      bit pass;
      $display("test %s, seed %s, %0d-antenna build", name, seed_name, n_ant_build);
      env.start();
      env.hardware_reset(10);
      env.wait_cycles(5);
      case (name)
        "full_load": full_load(READY_ALWAYS);
        "full_load_stalls": full_load(READY_STALLS);
        "full_load_random_ready": full_load(READY_RANDOM);
        "ant32": ant32();
        "prb24": prb24();
        "scs15": scs15();
        "full_scale": full_scale();
        "commit_before": commit_boundary(3);
        "commit_late": commit_boundary(2);
        "err_tag_mismatch": error_case(UL_ERR_TAG_MISMATCH);
        "err_subcarrier": error_case(UL_ERR_SUBCARRIER);
        "err_subband": error_case(UL_ERR_SUBBAND);
        "err_symbol": error_case(UL_ERR_SYMBOL);
        "err_slot": error_case(UL_ERR_SLOT);
        "err_missing_beat": error_case(UL_ERR_MISSING_BEAT);
        "err_short_symbol": error_case(UL_ERR_SHORT_SYMBOL);
        "err_overrun": error_case(UL_ERR_OVERRATE);
        "egress_stall": egress_stall();
        "egress_long_stall": egress_long_stall();
        "report_axi_error": report_case(1'b1);
        "report_ring_full": report_case(1'b0);
        "apb_rules": apb_rules();
        "random_config": random_config();
        "pulse_late": pulse_realign(1'b0);
        "pulse_early": pulse_realign(1'b1);
        "reset_hw_idle": reset_hardware(1'b0);
        "reset_hw_traffic": reset_hardware(1'b1);
        "reset_soft_idle": reset_soft(1'b0);
        "reset_soft_traffic": reset_soft(1'b1);
        "zero_weights": zero_weights();
        "commit_live_before": commit_live(3);
        "commit_live_near": commit_live(1);
        "commit_gap": commit_gap();
        "pulse_late_cut": pulse_late_cut();
        default: env.fail($sformatf("unknown test %s", name));
      endcase
      if (live_expected) check_live();
      env.wait_sets();
      env.check_set_timing();
      if (reports_checked) env.check_reports();
      pass = env.report(name);
      if (pass) $display("TEST PASSED %s checks=%0d", name, env.scoreboard.compared);
      else begin
        $display("TEST FAILED %s errors=%0d", name, env.scoreboard.mismatches + env.failures);
        $error("FAIL %s seed %s", name, seed_name);
      end
    endtask

    // -------------------------------------------------------------------------
    // LIVE WEIGHTS
    // -------------------------------------------------------------------------
    // One sounding occasion in slot 0 with a channel of its own, four sweeps
    // and D = 2. Its set is live from slot 2, where the measured traffic runs.
    function void prepare_live(int symbol = 1);
      sound_symbol = symbol;
      env.settings.cfg.sweeps = 4'd4;
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.k_forget = 4'd0;
      env.sounding_at(0, symbol);
      env.new_channel();
    endfunction

    task open_live();
      env.align_frame(env.sys.cycle + 40);
      env.ul_monitor.enabled = 1'b1;
      env.plan_sound_symbol(0, sound_symbol);
      env.start_activation(0);
    endtask

    task start_live(int symbol = 1);
      prepare_live(symbol);
      env.bring_up();
      open_live();
    endtask

    function void check_live();
      cm_sound_set set = null;
      foreach (env.sound.sets[i]) if (env.sound.sets[i].occasion == 0) set = env.sound.sets[i];
      if (set == null || !set.injected || set.live_slot != LIVE_SLOT)
        env.fail($sformatf("the set sounded in slot 0 did not go live at slot %0d", LIVE_SLOT));
    endfunction

    // Bring-up, the sounded set, then a run of symbols counted from the first live slot
    task traffic(int first, int count);
      start_live();
      env.plan_symbols(LIVE_SLOT + first / SYMBOLS_PER_SLOT, first % SYMBOLS_PER_SLOT, count);
      env.drain();
      env.check_counters();
    endtask

    // Every bank reads zero until the first set goes live, so every beam is zero
    task zero_weights();
      live_expected = 1'b0;
      env.scoreboard.zero_weights_only = 1'b1;
      env.bring_up();
      env.align_frame(env.sys.cycle + 40);
      env.ul_monitor.enabled = 1'b1;
      env.plan_symbols(first_symbol / SYMBOLS_PER_SLOT, first_symbol % SYMBOLS_PER_SLOT, symbols);
      env.drain();
      env.check_counters();
    endtask

    task full_load(cm_ready_mode_e mode);
      env.beam_monitor.mode = mode;
      env.beam_monitor.ready_percent = 70;
      env.beam_monitor.stall_length = 300;
      env.beam_monitor.stall_gap = 4000;
      env.cov_ready_mode = int'(mode);
      env.cg_backpressure.sample();
      traffic(first_symbol, symbols);
    endtask

    // One stall of 600 cycles in mid-symbol: 130 beats are held and the rest
    // dropped, then the backlog leaves one beat a cycle
    task egress_stall();
      env.cov_ready_mode = int'(READY_STALLS);
      env.cg_backpressure.sample();
      start_live();
      env.beam_monitor.stall_from = env.model.timing.symbol_start(LIVE_SLOT, 1) + 4000;
      env.beam_monitor.stall_until = env.beam_monitor.stall_from + 600;
      env.plan_symbols(LIVE_SLOT, 0, 2);
      env.drain();
      env.check_counters();
      if (env.scoreboard.egress_drops == 0) env.fail("the stall dropped no beat");
    endtask

    // A stall of 40,000 cycles from early in symbol 0 of the live slot, which
    // takes the oldest held beat more than 2^15 cycles past its due cycle
    task egress_long_stall();
      longint unsigned stall_from;
      longint unsigned stall_until;
      int backlog = 0;
      int first = -1;
      int recovered = -1;
      int on_time_after = 0;
      env.cov_ready_mode = int'(READY_STALLS);
      env.cg_backpressure.sample();
      env.scoreboard.keep_record = 1'b1;
      start_live();
      stall_from = env.model.timing.symbol_start(LIVE_SLOT, 0) + 3000;
      stall_until = stall_from + LONG_STALL;
      env.beam_monitor.stall_from = stall_from;
      env.beam_monitor.stall_until = stall_until;
      env.plan_symbols(LIVE_SLOT, 0, 5);
      env.drain();
      env.check_counters();
      $display("egress_long_stall: tready low in cycles %0d to %0d, %0d beats predicted dropped", stall_from,
               stall_until - 1, env.scoreboard.egress_drops);
      if (env.scoreboard.egress_drops == 0) env.fail("the stall dropped no beat");

      // backlog, one beat a cycle from the first ready cycle
      foreach (env.scoreboard.record_taken[i]) begin
        if (env.scoreboard.record_egress[i] >= stall_until || env.scoreboard.record_taken[i] < stall_until) continue;
        if (first < 0) first = i;
        if (i != first + backlog || env.scoreboard.record_taken[i] != stall_until + backlog)
          env.fail($sformatf("held beat %0d of the backlog taken in cycle %0d, expected %0d", backlog,
                             env.scoreboard.record_taken[i], stall_until + backlog));
        backlog++;
      end
      env.counters_checked++;
      if (backlog != MODEL_EGRESS_HELD)
        env.fail($sformatf("%0d beats held through the stall left after it, expected %0d", backlog, MODEL_EGRESS_HELD));

      // fixed latency again once the backlog is gone
      foreach (env.scoreboard.record_taken[i]) begin
        if (env.scoreboard.record_egress[i] < stall_until) continue;
        if (recovered < 0 && env.scoreboard.record_presented[i] == env.scoreboard.record_due[i]) recovered = i;
        if (recovered >= 0) begin
          if (env.scoreboard.record_presented[i] != env.scoreboard.record_due[i])
            env.fail($sformatf("beat presented in cycle %0d after the recovery, due in %0d",
                               env.scoreboard.record_presented[i], env.scoreboard.record_due[i]));
          else on_time_after++;
        end
      end
      env.counters_checked++;
      if (recovered < 0 || on_time_after < 1000)
        env.fail($sformatf("only %0d beats presented in their due cycle after the stall", on_time_after));
      else
        $display("egress_long_stall: %0d held beats left in cycles %0d to %0d, fixed latency from cycle %0d, %0d beats on time after it",
                 backlog, stall_until, stall_until + backlog - 1, env.scoreboard.record_presented[recovered],
                 on_time_after);
    endtask

    task random_config();
      cm_tb_random_cfg draw = new();
      draw.n_beam_max = n_ant_build / 4;
      draw.srandom(int'(cm_tb_rng::hash_name(seed_name)));
      if (!draw.randomize()) env.fail("random configuration has no solution");
      env.settings.ant64 = (n_ant_build == 64) ? draw.ant64 : 1'b1;
      env.settings.n_prb = draw.n_prb;
      env.settings.scs30 = draw.scs30;
      env.settings.cfg.n_subband = 3'(draw.n_subband);
      env.settings.cfg.n_beam = 5'(draw.n_beam);
      env.settings.cfg.out_shift = 3'(draw.out_shift);
      if (!env.settings.ant64) begin
        env.ul_driver.n_port_used = 2;
        env.ul_driver.junk_unused_ports = 1'b1;
      end
      env.beam_monitor.mode = cm_ready_mode_e'(draw.ready_mode);
      env.beam_monitor.stall_length = 300;
      env.beam_monitor.stall_gap = 4000;
      env.cov_ready_mode = draw.ready_mode;
      env.cg_backpressure.sample();
      $display("random_config: ant64 %0b, %0d PRBs, scs30 %0b, %0d subbands, %0d beams, out_shift %0d, ready mode %0d",
               env.settings.ant64, draw.n_prb, draw.scs30, draw.n_subband, draw.n_beam, draw.out_shift,
               draw.ready_mode);
      traffic(first_symbol, symbols);
    endtask

    task ant32();
      env.settings.ant64 = 1'b0;
      env.settings.cfg.n_beam = 5'd8;
      env.ul_driver.n_port_used = 2;
      env.ul_driver.junk_unused_ports = 1'b1;
      traffic(first_symbol, symbols);
    endtask

    task prb24();
      env.settings.n_prb = PRB_MIN;
      traffic(first_symbol, symbols);
    endtask

    task scs15();
      env.settings.scs30 = 1'b0;
      traffic(first_symbol, symbols);
    endtask

    task full_scale();
      env.settings.full_scale = 1'b1;
      traffic(first_symbol, symbols);
    endtask

    // A commit request whose access phase is `lead_cycles` cycles ahead of the
    // boundary after the first live slot. The new table idles symbol 0 of the
    // next slot, so its vectors are dropped by the scheduler only when the
    // commit was taken.
    task commit_boundary(int lead_cycles);
      longint unsigned boundary;
      cm_model_epoch epoch;
      int taken_slot;
      start_live();
      boundary = env.model.timing.slot_start(LIVE_SLOT + 1);
      env.plan_symbols(LIVE_SLOT, SYMBOLS_PER_SLOT - 2, 4);

      env.settings.symbol_table[env.slot_in_frame(LIVE_SLOT + 1)][0] = SYM_IDLE;
      env.write_shadow();
      env.apb.write_at(boundary - lead_cycles, REG_COMMIT, 32'h1, env.last_error);
      env.cover_commit(env.apb.last_access);
      if (env.apb.last_access != boundary - lead_cycles)
        env.fail($sformatf("commit access phase in cycle %0d, wanted %0d", env.apb.last_access, boundary - lead_cycles
                 ));
      epoch = env.settings_epoch();
      taken_slot = env.model.commit(env.apb.last_access, epoch);
      $display("commit access at boundary - %0d, model takes it at absolute slot %0d", lead_cycles, taken_slot);

      if (taken_slot == LIVE_SLOT + 1) begin
        env.cov_symbol = SYM_IDLE;
        env.cg_symbol.sample();
      end

      env.wait_until(boundary + 2);
      env.expect_read(REG_COMMIT, (taken_slot == LIVE_SLOT + 1) ? 32'h0 : 32'h1, 32'h1,
                      "COMMIT.REQUEST after the boundary");
      env.drain();
      env.check_counters();
    endtask

    // New output shift and beam count committed with the access phase
    // `lead_cycles` before the boundary after the first live slot, while the
    // last vectors of that slot are still in the array and egress. Three
    // cycles before, the change starts with the next slot. One cycle before,
    // it waits for the boundary after that.
    task commit_live(int lead_cycles);
      longint unsigned boundary;
      cm_model_epoch epoch;
      int taken_slot;
      int want_slot = (lead_cycles >= 3) ? LIVE_SLOT + 1 : LIVE_SLOT + 2;
      start_live();
      boundary = env.model.timing.slot_start(LIVE_SLOT + 1);
      env.plan_symbols(LIVE_SLOT, SYMBOLS_PER_SLOT - 2, 3);
      env.plan_symbol(LIVE_SLOT + 2, 0);

      env.settings.cfg.out_shift = (env.settings.cfg.out_shift == 3'd7) ? 3'd5 : env.settings.cfg.out_shift + 3'd1;
      env.settings.cfg.n_beam = 5'(n_ant_build / 8);
      env.write_shadow();
      env.apb.write_at(boundary - lead_cycles, REG_COMMIT, 32'h1, env.last_error);
      env.cover_commit(env.apb.last_access);
      if (env.apb.last_access != boundary - lead_cycles)
        env.fail($sformatf("commit access phase in cycle %0d, wanted %0d", env.apb.last_access, boundary - lead_cycles
                 ));
      epoch = env.settings_epoch();
      taken_slot = env.model.commit(env.apb.last_access, epoch);
      if (taken_slot != want_slot)
        env.fail($sformatf("model takes the commit at slot %0d, the rule gives %0d", taken_slot, want_slot));
      $display("output shift %0d and %0d beams committed at boundary - %0d, from slot %0d", epoch.cfg.out_shift,
               epoch.cfg.n_beam, lead_cycles, taken_slot);
      env.drain();
      env.check_counters();
    endtask

    // Two commits one slot apart: the second waits until 8 leading boundaries
    // after the first, with COMMIT.REQUEST set all the while. Its output shift
    // shows on the beams of that slot and not on those of the slot before.
    task commit_gap();
      cm_model_epoch epoch;
      int first_slot;
      int second_slot;
      longint unsigned access;
      start_live();
      env.plan_symbol(LIVE_SLOT, 0);
      env.wait_until(env.model.timing.slot_start(LIVE_SLOT) + 20000);
      env.request_commit();
      env.cover_commit(env.apb.last_access);
      first_slot = env.model.commit(env.apb.last_access, env.settings_epoch());
      env.wait_until(env.model.timing.slot_start(first_slot) + 20000);

      env.settings.cfg.out_shift = (env.settings.cfg.out_shift == 3'd7) ? 3'd5 : env.settings.cfg.out_shift + 3'd1;
      env.write_shadow();
      access = env.model.timing.slot_start(first_slot + 1) - 500;
      env.apb.write_at(access, REG_COMMIT, 32'h1, env.last_error);
      env.cover_commit(env.apb.last_access);
      epoch = env.settings_epoch();
      second_slot = env.model.commit(env.apb.last_access, epoch);
      if (first_slot != LIVE_SLOT + 1 || second_slot != first_slot + 8)
        env.fail($sformatf("model takes the commits at slots %0d and %0d, the rule gives %0d and %0d", first_slot,
                           second_slot, LIVE_SLOT + 1, LIVE_SLOT + 9));
      env.plan_symbol(second_slot - 1, 0);
      env.plan_symbol(second_slot, 0);
      for (int s = first_slot + 1; s < second_slot; s++) begin
        env.wait_until(env.model.timing.slot_start(s) + 4);
        env.expect_read(REG_COMMIT, 32'h1, 32'h1, $sformatf("COMMIT.REQUEST in slot %0d", s));
      end
      env.wait_until(env.model.timing.slot_start(second_slot) + 4);
      env.expect_read(REG_COMMIT, 32'h0, 32'h1, $sformatf("COMMIT.REQUEST in slot %0d", second_slot));
      env.drain();
      env.check_counters();
    endtask

    // One error in symbol 1 of slot 0, clean symbols around it
    task error_case(cm_ul_error_e error);
      int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
      int at = env.rng.range(100, n_sc - 300);
      env.settings.bursts = 1'b0;
      start_live();
      env.plan_symbol(LIVE_SLOT, 0);
      env.plan_symbol(LIVE_SLOT, 1, error, at);
      env.plan_symbol(LIVE_SLOT, 2);
      $display("error %s at vector %0d of symbol 1", error.name(), at);
      env.drain();
      env.check_counters();
    endtask

    // Sounding in symbol 12 of slot 0 gives one job per subband and one report
    // each, and the set carries the traffic of slot 2. Either every write
    // response is SLVERR, which leaves the ring contents undefined, or the
    // ring has 2 slots and takes only the first report.
    task report_case(bit axi_error);
      int jobs;
      int written;
      reports_checked = 1'b0;
      if (axi_error) env.axi.error_percent = 100;
      else begin
        env.ring_slots = 2;
        env.reports_visible = 1'b0;
      end
      start_live(12);
      env.plan_symbols(LIVE_SLOT, 0, 2);

      // every job ends before the set is due at slot 2, or raises a deadline alarm
      jobs = int'(env.settings.cfg.n_subband);
      written = axi_error ? jobs : 1;
      env.wait_until(env.model.timing.slot_start(LIVE_SLOT) + 64);
      if (env.axi.bursts_done != written)
        env.fail($sformatf("%0d report bursts completed by slot 2, expected %0d", env.axi.bursts_done, written));
      env.drain();
      if (axi_error) env.model.events[EVENT_AXI_ERROR] = jobs;
      else env.model.events[EVENT_REPORT_DROP] = jobs - 1;
      env.check_counters();
      check_reports(0, written);
    endtask

    // Refused writes leave the register alone and raise PSLVERR
    task apb_rules();
      logic [31:0] value;
      logic error;
      prepare_live();
      env.bring_up();
      env.apb.write(REG_STATIC0, 32'h0000_0018, error);
      if (error !== 1'b1) env.fail("static write while enabled was not refused");
      env.expect_read(REG_STATIC0, 32'(env.settings.n_prb), 32'h1FF, "STATIC0 after a refused write");
      env.apb.write(REG_SHADOW0, 32'h0000_0400, error);
      if (error !== 1'b1) env.fail("SHADOW0 with a zero beam count was not refused");
      env.apb.write(12'h7F0, 32'h1, error);
      if (error !== 1'b1) env.fail("write to an unmapped address was not refused");
      env.apb.read(12'h7F0, value, error);
      if (error !== 1'b1 || value !== 32'h0) env.fail($sformatf("unmapped read gave %h, error %b", value, error));
      env.apb.write(REG_SHADOW1 + 12'h2, 32'h1, error);
      if (error !== 1'b1) env.fail("unaligned write was not refused");
      env.expect_read(REG_SHADOW0, {
                      4'h0,
                      4'(env.settings.cfg.k_forget),
                      4'h0,
                      4'(env.settings.cfg.sweeps),
                      5'h0,
                      3'(env.settings.cfg.n_subband),
                      3'h0,
                      5'(env.settings.cfg.n_beam)
                      }, 32'h0F0F_071F, "SHADOW0 after refused writes");

      // byte lanes
      env.apb.access(1'b1, REG_SHADOW1, 32'h0000_0503, 4'b0010, value, error);
      if (error !== 1'b0) env.fail("SHADOW1 write of lane 1 refused");
      env.expect_read(REG_SHADOW1, {21'h0, 3'h5, 5'h0, 3'(env.settings.cfg.d_delay)}, 32'h0000_0707,
                      "SHADOW1 after a lane 1 write");

      // the block still carries traffic
      open_live();
      env.plan_symbol(LIVE_SLOT, 0);
      env.drain();
      env.check_counters();
    endtask

    // One report per job in ring order. Header fields only, because the
    // eigenvalues and the exponent are not predicted here. The first occasion
    // after a hardware reset finds every AVG invalid, so bit 49 is set.
    task check_reports(int occasion, int jobs);
      bit [3:0] seen = '0;
      if (env.axi.headers.size() != jobs)
        env.fail($sformatf("%0d reports written, expected %0d", env.axi.headers.size(), jobs));
      foreach (env.axi.headers[i]) begin
        logic [63:0] header = env.axi.headers[i];
        logic [31:0] want_addr = RING_BASE + 32'(512 * (i % env.ring_slots));
        if (env.axi.burst_addresses[i] != want_addr)
          env.fail($sformatf("report %0d written at %h, expected %h", i, env.axi.burst_addresses[i], want_addr));
        env.counters_checked++;
        if (header[15:0] != 16'(occasion) || header[20:16] != 5'(env.slot_in_frame(
                occasion
            )) || header[31:22] != 10'h0 || header[35:34] != 2'b00 || header[39:36] != env.settings.cfg.sweeps ||
                header[50:48] != 3'b010 || header[63:51] != '0)
          env.fail($sformatf(
                   "report %0d header %h: expected occasion %0d, frame 0, sweeps %0d, flags 010",
                   i,
                   header,
                   occasion,
                   env.settings.cfg.sweeps
                   ));
        seen[header[33:32]] = 1'b1;
      end
      if (jobs == int'(env.settings.cfg.n_subband) && seen != 4'((1 << jobs) - 1))
        env.fail($sformatf("reports cover subbands %b", seen));
      env.expect_read(REG_RING_WR_PTR, 32'(jobs % env.ring_slots), 32'hFFFF, "RING_WR_PTR after the reports");
    endtask

    // A pulse outside the window. Late: its frame start falls in slot 0 of the
    // second frame, whose own pulse came on time, and restarts slot 0 without a
    // boundary. Early: it falls in the slot after the first live one and is a
    // forced boundary that counts. Traffic follows the new alignment.
    task pulse_realign(bit early);
      longint unsigned pulse;
      longint unsigned start;
      int abs_slot;
      int frame_slot = env.model.timing.slots_per_frame();
      start_live(12);
      if (early) begin
        env.plan_symbol(LIVE_SLOT, 0);
        start = env.model.timing.slot_start(LIVE_SLOT + 1) + 5000;
      end else begin
        env.pulse_gen.schedule(env.model.timing.slot_start(frame_slot) - env.settings.pulse_offset - PULSE_TO_FRAME);
        env.plan_symbol(frame_slot, 0);
        start = env.model.timing.slot_start(frame_slot) + 30000;
      end
      pulse = start - env.settings.pulse_offset - PULSE_TO_FRAME;
      if (env.model.timing.pulse_is_late(start) == early) env.fail("pulse case set up wrongly");
      abs_slot = early ? env.model.timing.abs_slot_at(start) + 1 : frame_slot;
      env.pulse_gen.schedule(pulse);
      env.wait_until(start);
      env.model.timing.align(start, abs_slot);
      env.model.realign(start);
      env.realigned = 1'b1;
      if (early) env.model.events[EVENT_PULSE_EARLY]++;
      else env.model.events[EVENT_PULSE_LATE]++;

      env.plan_symbols(abs_slot, 0, 2);
      env.wait_until(start + 20);
      env.expect_read(REG_ABS_SLOT, 32'(abs_slot), 32'hFFFF, "ABS_SLOT after the realignment");
      env.expect_read(REG_POSITION, 32'h8000_0000, 32'h8000_0F1F, "POSITION after the realignment");
      env.drain();
      env.check_counters();
    endtask

    // A late pulse whose frame start cuts symbol 0 of slot 0 in the second
    // frame. The upstream stops the cut symbol 64 cycles ahead of the frame
    // start and restarts it from subcarrier 0, so the cut symbol ends short
    // with exactly one underrun and nothing else is lost.
    task pulse_late_cut();
      int frame_slot = env.model.timing.slots_per_frame();
      longint unsigned start;
      int kept;
      env.settings.bursts = 1'b0;
      start_live(12);
      env.pulse_gen.schedule(env.model.timing.slot_start(frame_slot) - env.settings.pulse_offset - PULSE_TO_FRAME);
      start = env.model.timing.slot_start(frame_slot) + 6000;
      kept = (6000 - env.settings.lead - 64) / 4;
      env.plan_symbol(frame_slot, 0, UL_ERR_SHORT_SYMBOL, kept);
      env.pulse_gen.schedule(start - env.settings.pulse_offset - PULSE_TO_FRAME);
      if (!env.model.timing.pulse_is_late(start)) env.fail("pulse case set up wrongly");
      env.wait_until(start);
      env.model.timing.align(start, frame_slot);
      env.model.realign(start);
      env.realigned = 1'b1;
      env.model.events[EVENT_PULSE_LATE]++;
      env.plan_symbols(frame_slot, 0, 2);
      env.drain();
      if (env.model.events[EVENT_UNDERRUN] != 1 || env.model.events[EVENT_TAG] != 0)
        env.fail($sformatf("model predicts %0d underruns and %0d tag errors for the cut symbol, expected 1 and 0",
                           env.model.events[EVENT_UNDERRUN], env.model.events[EVENT_TAG]));
      env.check_counters();
    endtask

    // Hardware reset while idle or in mid-traffic, then an APB access and a UL
    // beat in the first cycle after it ends, then clean traffic again
    task reset_hardware(bit in_traffic);
      longint unsigned reset_at;
      longint unsigned release_at;
      logic [31:0] value;
      logic error;
      start_live();
      env.plan_symbols(LIVE_SLOT, 0, 2);
      reset_at = env.model.timing.symbol_start(LIVE_SLOT, in_traffic ? 1 : 0) + (in_traffic ? 5000 : 0);
      if (!in_traffic) begin
        env.drain();
        reset_at = env.sys.cycle + 1;
      end
      env.wait_until(reset_at);
      env.cov_reset_kind = in_traffic ? 2 : 0;
      env.cg_reset.sample();

      // after the reset every bank reads zero again, which the last symbols check
      env.scoreboard.zero_weights_allowed = 1'b1;
      env.sys.rst_n <= 1'b0;
      env.generation++;
      env.ul_monitor.enabled = 1'b0;
      env.ul_driver.flush();
      env.cut(reset_at, reset_at);
      env.sound.hardware_reset(reset_at);
      env.model.reset();
      env.model.weights.reset();
      env.model.epochs.delete();
      env.model.last_commit_valid = 1'b0;
      env.model.timing.aligned = 1'b0;
      release_at = reset_at + 8;
      env.ul_driver.probe_timing = env.model.timing;
      env.ul_driver.probe_at = release_at + 1;
      env.wait_until(release_at);
      env.sys.rst_n <= 1'b1;

      // setup phase and probe beat in the first cycle after the release
      fork
        env.apb.access(1'b0, REG_ID, 32'h0, 4'h0, value, error, 1'b1);
        env.check_probe_refused(release_at + 1);
      join
      if (value !== ID_VALUE || error !== 1'b0)
        env.fail($sformatf("ID read right after reset gave %h, error %b", value, error));
      env.model.clear_counts();
      env.expect_read(REG_CTRL, 32'h0, 32'h3, "CTRL after reset");
      env.expect_read(REG_STATIC0, 32'h0001_1111, 32'h0F01_11FF, "STATIC0 after reset");

      env.settings.symbol_table[0][sound_symbol] = SYM_UL_DATA;
      env.bring_up();
      env.align_frame(env.sys.cycle + 40);
      env.ul_monitor.enabled = 1'b1;
      env.plan_symbols(0, 0, 2);
      env.drain();
      env.check_counters();
    endtask

    // Soft reset while idle or in mid-traffic. Beats offered on every port
    // during the reset check that the first cycle after it takes a beat.
    task reset_soft(bit in_traffic);
      longint unsigned reset_at;
      longint unsigned access;
      logic [31:0] value;
      logic error;
      start_live();
      env.plan_symbols(LIVE_SLOT, 0, 3);
      reset_at = env.model.timing.symbol_start(LIVE_SLOT, 1) + (in_traffic ? 5000 : -150);
      env.apb.write_at(reset_at, REG_CTRL, 32'h3, error);
      access = env.apb.last_access;
      env.ul_monitor.enabled = 1'b0;
      env.model.reset();
      env.cut(access, access + 2);
      env.cov_reset_kind = in_traffic ? 3 : 1;
      env.cg_reset.sample();

      // back-to-back reads through the reset and past its end
      fork
        env.wait_soft_reset_end();
        begin
          int reads = 0;
          env.apb.access(1'b0, REG_SHADOW0, 32'h0, 4'h0, value, error, 1'b1);
          while (env.ul_driver.probe_hold ||
          reads++
          < 4) begin
            if (error || value[10:8] != env.settings.cfg.n_subband)
              env.fail($sformatf("SHADOW0 around the soft reset reads %h, error %b", value, error));
            env.apb.access(1'b0, REG_SHADOW0, 32'h0, 4'h0, value, error, 1'b1);
          end
        end
      join
      env.expect_read(REG_CTRL, 32'h1, 32'h3, "CTRL after soft reset");
      env.drain();
      env.check_counters();
    endtask
  endclass

endpackage
