    // -------------------------------------------------------------------------
    // RANDOM TRACKING
    // -------------------------------------------------------------------------
    localparam int TRACK_IDLE_RESET_FROM = 70000;  // cycles into a slot, after any sounding symbol
    localparam int TRACK_COMMIT_FROM = 100000;  // cycles into a slot, after the write-backs of the slot
    localparam int TRACK_LOSS_THR_MIN = CAPTURE_THR_RESET;  // a replacement at k = 0 must trip at this threshold or above

    cm_epoch_cfg_t track_shadow2;  // SHADOW2 as the register holds it
    bit track_occasion[int];
    bit track_replaced[int];
    bit track_wback_cut[int];  // occasions planned for a soft reset in a write-back
    bit track_quiet[int];  // slots without data symbol 0, to keep the ingress idle around that reset
    bit track_stall_planned[int];
    int track_commits;
    int track_restarts;
    int track_restarts_dropped;
    int track_refresh_below;
    int track_late_writes;  // SHADOW2 writes in cycle B - 2 or later of their commit
    int track_write_offsets[int];
    int track_wback_resets;
    int track_idle_resets;
    int track_abandoned;  // complete sets dropped by an idle soft reset
    int track_stalls;
    int track_silent;

    function void draw_shadow2(inout cm_epoch_cfg_t cfg, input bit first);
      int pick = env.rng.below(100);
      int count = 0;
      int losses;
      int no_energy;
      cfg.track_en = first ? 1'b1 : env.rng.chance(85);
      cfg.restart = 1'b0;
      if (first) cfg.warm_sweeps = 2'(env.rng.range(1, 3));
      else begin
        // of the two other counts, one that no warm job has run with yet
        int previous = int'(cfg.warm_sweeps);
        int drawn = (previous + env.rng.range(0, 1)) % 3 + 1;
        int other = 6 - previous - drawn;
        logic [2:0] seen = warm_sweep_counts();
        if (seen[drawn-1] && !seen[other-1]) drawn = other;
        cfg.warm_sweeps = 2'(drawn);
      end
      foreach (env.sound.warm_count[s]) if (env.sound.warm_count[s] > count) count = env.sound.warm_count[s];
      if (!first && count >= 2 && (env.rng.chance(50) || track_refresh_below == 0)) begin
        cfg.refresh = TRK_REFRESH_W'(env.rng.range(1, count - 1));
        track_refresh_below++;
        $display("track_random: REFRESH %0d drawn below the warm count %0d", cfg.refresh, count);
      end else if (pick < 30) cfg.refresh = TRK_REFRESH_W'(env.rng.range(1, 4));
      else if (pick < 50) cfg.refresh = TRK_REFRESH_W'(256);
      else cfg.refresh = TRK_REFRESH_W'(env.rng.range(1, 256));
      pick = env.rng.below(100);
      model_jobs(losses, no_energy);
      // keep a threshold that a replacement trips until the model has run a lost job
      if (losses == 0 && pick >= 85) pick = env.rng.below(85);
      if (pick < 50) cfg.capture_thr = TRK_CAPTURE_W'(CAPTURE_THR_RESET);
      else if (pick < 70) cfg.capture_thr = TRK_CAPTURE_W'(env.rng.range(CAPTURE_THR_RESET, 255));
      else if (pick < 85) cfg.capture_thr = TRK_CAPTURE_W'(env.rng.range(150, CAPTURE_THR_RESET));
      else cfg.capture_thr = TRK_CAPTURE_W'(env.rng.range(0, 100));
    endfunction

    function string shadow2_text(cm_epoch_cfg_t cfg);
      return $sformatf("track_en %0b restart %0b warm_sweeps %0d refresh %0d capture_thr %0d", cfg.track_en,
                       cfg.restart, cfg.warm_sweeps, cfg.refresh, cfg.capture_thr);
    endfunction

    // Every user column turns by `degrees` towards an independent one of the same power
    function void move_channel(real degrees);
      real c = $cos(degrees * TWO_PI / 360.0);
      real s = $sin(degrees * TWO_PI / 360.0);
      for (int b = 0; b < SUBBAND_MAX; b++) begin
        for (int u = 0; u < env.users; u++) begin
          real gain = $pow(10.0, -env.user_step_db * u / 20.0) / $sqrt(2.0 * env.users);
          for (int a = 0; a < env.h_re[b][u].size(); a++) begin
            env.h_re[b][u][a] = c * env.h_re[b][u][a] + s * env.gauss() * gain;
            env.h_im[b][u][a] = c * env.h_im[b][u][a] + s * env.gauss() * gain;
          end
        end
      end
    endfunction

    task read_at(longint unsigned complete, logic [11:0] addr, output logic [31:0] data);
      logic error;
      while (env.sys.cycle + 3 < complete) @(posedge env.sys.clk);
      env.apb.read(addr, data, error);
      if (error || env.apb.last_access != complete)
        env.fail($sformatf("read of %h in cycle %0d, error %b, wanted cycle %0d", addr, env.apb.last_access, error,
                           complete));
    endtask

    task write_shadow2_at(longint unsigned complete, cm_epoch_cfg_t cfg);
      logic error;
      env.apb.write_at(complete, REG_SHADOW2, cm_tb_env::shadow2_value(cfg), error);
      if (error || env.apb.last_access != complete)
        env.fail($sformatf("SHADOW2 write in cycle %0d, error %b, wanted cycle %0d", env.apb.last_access, error,
                           complete));
    endtask

    task check_shadow2(longint unsigned complete, string when);
      logic [31:0] value;
      logic [31:0] want = cm_tb_env::shadow2_value(track_shadow2);
      read_at(complete, REG_SHADOW2, value);
      env.checks++;
      if (value !== want)
        env.fail($sformatf("SHADOW2 %s reads %h in cycle %0d, expected %h (%s)", when, value, env.apb.last_access,
                           want, shadow2_text(track_shadow2)));
    endtask

    // A restart pulse in [B - 2, B + 1] is safe for the model when it misses
    // every job or lands after a job's decision and before its last V word.
    // Elsewhere the model cannot tell on which side of the event the job falls.
    function bit restart_clear_of_jobs(longint unsigned boundary);
      longint unsigned first = boundary - 2;
      longint unsigned last = boundary + 1;
      foreach (env.sound.sets[i]) begin
        cm_sound_set set = env.sound.sets[i];
        if (set.skipped || set.abandoned) continue;
        foreach (set.jobs[j]) begin
          cm_sound_job_result job = set.jobs[j];
          if (last + 2 < job.start_early || first > job.wback_late + 2) continue;
          if (first > job.decide_late + 2 && last + 2 < job.wback_early) continue;
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Shadow writes and a commit request in the slot before boundary s, then a
    // second SHADOW2 write near the boundary. A write whose access phase is in
    // B - 3 or earlier joins the epoch, a later one waits for the next commit.
    task track_commit(int s, bit short_run);
      longint unsigned boundary = env.model.timing.slot_start(s);
      longint unsigned request;
      longint unsigned second = 0;
      int offset = 0;
      int pick;
      int first_slot;
      bit force_restart = track_restarts == 0 && (track_commits >= 1 || short_run);
      // warm jobs have run with one sweep count only, so this commit changes it
      bit force_sweeps = warm_sweep_counts() == (3'b1 << (int'(env.settings.cfg.warm_sweeps) - 1));
      bit rewrite = env.rng.chance(70) || force_restart || force_sweeps;
      bit has_second;
      bit safe;
      cm_epoch_cfg_t late_value;
      cm_model_epoch epoch;
      cm_epoch_cfg_t previous = env.settings.cfg;
      logic error;
      env.wait_until(env.model.timing.slot_start(s - 1) + TRACK_COMMIT_FROM);
      safe = restart_clear_of_jobs(boundary);

      // first write and the request
      if (rewrite) begin
        draw_shadow2(env.settings.cfg, 1'b0);
        env.settings.cfg.restart = env.rng.chance(40) || force_restart;
      end else env.settings.cfg = track_shadow2;
      if (env.settings.cfg.restart && !safe) begin
        env.settings.cfg.restart = 1'b0;
        rewrite = 1'b1;
        track_restarts_dropped++;
      end
      if (rewrite) begin
        env.write_reg(REG_SHADOW2, cm_tb_env::shadow2_value(env.settings.cfg));
        track_shadow2 = env.settings.cfg;
      end
      check_shadow2(env.sys.cycle + 4, "after the first write");
      request = boundary - env.rng.range(1000, 40000);
      if (request < env.sys.cycle + 8) request = env.sys.cycle + 8;
      env.apb.write_at(request, REG_COMMIT, 32'h1, error);
      if (error || env.apb.last_access != request)
        env.fail($sformatf("commit access in cycle %0d, wanted %0d", env.apb.last_access, request));
      env.cover_commit(env.apb.last_access);
      epoch = env.settings_epoch();
      first_slot = env.model.commit(env.apb.last_access, epoch);
      env.checks++;
      if (first_slot != s) env.fail($sformatf("the commit is taken at slot %0d, the test placed it for %0d", first_slot, s));

      // second write, from three cycles ahead of the boundary to one after it
      pick = env.rng.below(100);
      has_second = pick >= 20;
      if (pick < 20) offset = 0;
      else if (pick < 45) offset = -1;
      else if (pick < 55) offset = -2;
      else if (pick < 65) offset = -3;
      else if (pick < 70) offset = -4;
      else if (pick < 80) offset = 0;
      else if (pick < 85) offset = 1;
      else offset = -env.rng.range(5, 500);
      if (has_second) begin
        late_value = track_shadow2;
        draw_shadow2(late_value, 1'b0);
        if (force_sweeps && offset <= -3 && late_value.warm_sweeps == previous.warm_sweeps)
          late_value.warm_sweeps = env.settings.cfg.warm_sweeps;
        late_value.restart = env.rng.chance(40) || (force_restart && offset <= -3);
        second = longint'(boundary) + longint'(offset);  // an unsigned sum would zero-extend the offset
        // a restart that joins this epoch must stay clear of the jobs as well
        if (offset <= -3 && late_value.restart && !safe) late_value.restart = 1'b0;
        if (offset <= -3) epoch.cfg = late_value;
        else track_late_writes++;
        write_shadow2_at(second, late_value);
        track_shadow2 = late_value;
        if (track_write_offsets.exists(offset)) track_write_offsets[offset]++;
        else track_write_offsets[offset] = 1;
      end
      env.settings.cfg = epoch.cfg;

      // the commit clears RESTART at the end of B - 1 unless a write came after B - 3
      if (epoch.cfg.restart) begin
        env.sound.restart_at(boundary);
        track_restarts++;
        if (!has_second || offset <= -3) begin
          if (env.sys.cycle + 3 < boundary - 1) check_shadow2(boundary - 1, "in the cycle before the boundary");
          track_shadow2.restart = 1'b0;
        end
      end
      track_commits++;
      $display("track_random: commit %0d from slot %0d, request %0d, %s, second write %s, register %s",
               track_commits, first_slot, request, shadow2_text(epoch.cfg),
               has_second ? $sformatf("at B%0d", offset) : "none", shadow2_text(track_shadow2));
      check_shadow2((env.sys.cycle + 3 < boundary) ? boundary : env.sys.cycle + 4, "after the boundary");
    endtask

    // Lost and no-energy jobs of the model that ran, a cut set counting up to its cut
    // Sweep counts of the warm jobs the model has run, bit c - 1 for count c
    function logic [2:0] warm_sweep_counts();
      logic [2:0] counts = '0;
      foreach (env.sound.sets[i]) begin
        cm_sound_set set = env.sound.sets[i];
        int ran = set.completes() ? set.jobs.size() : set.partial_reports;
        for (int j = 0; j < ran && j < set.jobs.size(); j++)
          if (set.jobs[j].warm) counts[set.jobs[j].sweeps-1] = 1'b1;
      end
      return counts;
    endfunction

    function void model_jobs(output int losses, output int no_energy);
      losses = 0;
      no_energy = 0;
      foreach (env.sound.sets[i]) begin
        cm_sound_set set = env.sound.sets[i];
        int ran = set.completes() ? set.jobs.size() : set.partial_reports;
        for (int j = 0; j < ran && j < set.jobs.size(); j++) begin
          losses += set.jobs[j].loss;
          no_energy += set.jobs[j].no_energy;
        end
      end
    endfunction

    // No job running and no occasion open. A complete set that waits to go
    // live is abandoned by the reset, and its write-backs stay.
    function bit track_idle(longint unsigned cycle, output int pending);
      pending = -1;
      foreach (env.sound.sets[i]) begin
        cm_sound_set set = env.sound.sets[i];
        if (set.injected || set.abandoned || set.skipped || set.live_slot < 0) continue;
        if (set.jobs[set.jobs.size()-1].wback_late + 1000 >= cycle) return 1'b0;
        pending = set.occasion;
      end
      // and no report held by a closed port
      foreach (env.sound.sets[i]) begin
        cm_sound_set set = env.sound.sets[i];
        if (set.skipped || set.abandoned) continue;
        foreach (set.jobs[j]) if (set.jobs[j].report_late + REPORT_LAG + REPORT_BEATS_LAG + 1000 >= cycle) return 1'b0;
      end
      if (env.sound.occasions.size() != 0) return 1'b0;
      return env.sound.sequencer_free_late + 1000 < cycle;
    endfunction

    // The soft reset lands between the write-back start and its last V word
    // of the chosen job. Write-back starts are seen through the bench probe,
    // which places the reset and is never compared.
    task wback_cut(int abs_slot, cm_sound_set set, int cut);
      cm_sound_job_result job = set.jobs[cut];
      longint unsigned start = 0;
      longint unsigned reset_cycle;
      int guard = 0;
      while (start == 0 && guard++ < 200000) begin
        @(posedge env.sys.clk);
        foreach (probe_wback_start[i])
        if (probe_wback_start[i] >= job.done_early && probe_wback_start[i] <= job.done_late + 16)
          start = probe_wback_start[i];
      end
      if (start == 0) begin
        env.fail($sformatf("no write-back of %s seen", job.describe()));
        return;
      end
      env.soft_reset(start + env.rng.range(6, n_ant_build + 1));
      reset_cycle = env.soft_reset_access + 1;
      env.checks++;
      foreach (probe_wback_done[i])
      if (probe_wback_done[i] > start && probe_wback_done[i] <= reset_cycle)
        env.fail($sformatf("the write-back of %s ended in cycle %0d, before the soft reset", job.describe(),
                           probe_wback_done[i]));
      env.checks++;
      if (!set.abandoned) env.fail($sformatf("the model keeps occasion %0d after the soft reset", abs_slot));
      else env.sound.writeback_cut(set, cut, reset_cycle);
      track_wback_resets++;
      $display("track_random: soft reset from cycle %0d in the write-back of %s, which began in %0d", reset_cycle,
               job.describe(), start);
    endtask

    // Activation of one occasion, with its back-pressure or its write-back reset
    task track_occasion_run(int abs_slot);
      longint unsigned close = env.model.timing.slot_start(abs_slot + 1) + SOUND_CLOSE_GUARD;
      env.axi.ready_percent = track_wback_cut.exists(abs_slot) ? 100 : env.rng.range(40, 100);
      env.start_activation(abs_slot);
      if (track_stall_planned.exists(abs_slot)) begin
        env.wait_until(close - 200);
        if (env.sound.report_taken_late + 200 < close) begin
          // the stall may outlast the jobs, which then wait for it, and watch_reports times every report from its end
          int longest = int'(env.settings.cfg.n_subband) * env.sound.job_cycles(int'(env.settings.cfg.sweeps)) + 2000;
          env.sound.report_closed_until = close + 16 + env.rng.range(500, longest);
          track_stalls++;
          env.wait_until(close + 16);
          env.axi.stalled = 1'b1;
          $display("track_random: report port stalled from %0d to %0d", env.sys.cycle, env.sound.report_closed_until);
          while (env.sys.cycle + 1 < env.sound.report_closed_until) @(posedge env.sys.clk);
          env.axi.stalled = 1'b0;
        end
      end
      if (track_wback_cut.exists(abs_slot)) begin
        cm_sound_set set;
        int energy[$];
        env.wait_until(close + 32);
        set = set_of(abs_slot);
        if (set != null) foreach (set.jobs[j]) if (!set.jobs[j].no_energy) energy.push_back(j);
        // A set whose jobs reach the slot of the next occasion is left alone, because the reset would cut its sounding.
        if (set == null || set.skipped || energy.size() == 0 ||
            set.jobs[set.jobs.size()-1].wback_late + 1000 >= env.model.timing.symbol_start(abs_slot + 2, 0)) begin
          $display("track_random: no write-back reset in occasion %0d, its jobs run late", abs_slot);
          return;
        end
        wback_cut(abs_slot, set, energy[env.rng.below(energy.size())]);
      end
    endtask

    // Occasions in random slots with a free slot before each, k = 0 on the
    // full band. The run never skips an occasion for want of a bank, commits
    // RESTART only while enabled and keeps ANT64. +SLOTS=N sets the length.
    task track_random();
      int slots = 16;
      int symbol = env.rng.range(3, 6);
      int last_sound;
      int occasions = 0;
      int mismatches_logged = 0;
      void'($value$plusargs("SLOTS=%d", slots));
      last_sound = slots - 5;
      env.ring_slots = 1024;
      env.settings.n_prb = PRB_MAX;
      env.settings.track_shadow = 1'b1;
      env.settings.cfg.k_forget = 4'd0;
      env.settings.cfg.d_delay = 3'(env.rng.range(2, 4));
      env.settings.cfg.sweeps = 4'(env.rng.range(4, 10));
      env.settings.cfg.n_subband = 3'(env.rng.range(2, 4));
      env.settings.cfg.n_beam = 5'(env.rng.range(1, n_ant_build / 4));
      draw_shadow2(env.settings.cfg, 1'b1);
      track_shadow2 = env.settings.cfg;
      for (int s = 0; s < SLOTS_PER_FRAME_MAX; s++) env.sounding_at(s, symbol);
      $display("track_random: %0d slots, sounding in symbol %0d, D %0d sweeps %0d subbands %0d beams %0d, %s", slots,
               symbol, env.settings.cfg.d_delay, env.settings.cfg.sweeps, env.settings.cfg.n_subband,
               env.settings.cfg.n_beam, shadow2_text(env.settings.cfg));
      env.new_channel();
      start_traffic();
      fork
        env.watch_reports();
      join_none
      for (int f = 1; f <= slots / 20 + 1; f++)
        env.pulse_gen.schedule(env.model.timing.slot_start(20 * f) - env.settings.pulse_offset - PULSE_TO_FRAME);

      for (int s = 0; s < slots; s++) begin
        if (s > 0) env.wait_for_slot(s - 1);
        if (s > 0 && track_occasion.exists(s - 1)) begin
          automatic int o = s - 1;
          fork
            track_occasion_run(o);
          join_none
        end

        // symbols of slot s
        if (!track_quiet.exists(s)) data_symbols(s, 0, 1);
        if (s <= last_sound && !track_occasion.exists(s - 1) && env.rng.chance(70)) begin
          int silent = -1;
          int losses;
          int no_energy;
          cm_epoch_cfg_t cfg = env.model.epoch_of(s).cfg;
          model_jobs(losses, no_energy);
          track_occasion[s] = 1'b1;
          if (occasions > 0 && (env.rng.chance(12) || (occasions >= 2 && losses == 0 && cfg.track_en &&
                                                        int'(cfg.capture_thr) >= TRACK_LOSS_THR_MIN))) begin
            env.new_channel();
            track_replaced[s] = 1'b1;
          end else if (occasions > 0) move_channel(env.rng.range(0, 30) / 10.0);
          if (env.rng.chance(20) || (occasions >= 2 && no_energy == 0))
            silent = env.rng.below(int'(env.model.epoch_of(s).cfg.n_subband));
          if (silent >= 0) begin
            env.silent[silent] = 1'b1;
            track_silent++;
          end
          if (occasions > 0 && !track_replaced.exists(s) &&
              (env.rng.chance(20) || (track_wback_resets == 0 && track_wback_cut.num() < 2))) begin
            track_wback_cut[s] = 1'b1;
            track_quiet[s+1] = 1'b1;
          end else if (occasions > 0 && (env.rng.chance(25) || (occasions >= 3 && track_stall_planned.num() == 0)))
            track_stall_planned[s] = 1'b1;
          env.plan_sound_symbol(s, symbol);
          foreach (env.silent[b]) env.silent[b] = 1'b0;
          occasions++;
          $display("track_random: occasion %0d%s%s%s", s, track_replaced.exists(s) ? ", channel replaced" : "",
                   (silent >= 0) ? $sformatf(", subband %0d silent", silent) : "",
                   track_wback_cut.exists(s) ? ", soft reset planned in a write-back" : "");
        end
        env.plan_symbol(s, SYMBOLS_PER_SLOT - 1);

        // soft reset with nothing in flight, then a commit for boundary s
        if (s > 0 && env.rng.chance(30)) begin
          int pending;
          longint unsigned at = env.model.timing.slot_start(s - 1) + TRACK_IDLE_RESET_FROM + env.rng.below(20000);
          env.wait_until(at - 8);
          if (!track_occasion.exists(s - 1) && track_idle(at, pending)) begin
            env.soft_reset(at);
            track_idle_resets++;
            if (pending >= 0) begin
              track_abandoned++;
              $display("track_random: soft reset abandons the complete set of occasion %0d", pending);
            end
          end
        end
        if (env.model.last_commit_valid ? s - env.model.last_commit_slot >= 8 && (env.rng.chance(60) ||
            s - env.model.last_commit_slot >= 10) : s >= 3 && (env.rng.chance(50) || s >= 5))
          track_commit(s, slots < 40);

        if (env.scoreboard.mismatches != mismatches_logged) begin
          mismatches_logged = env.scoreboard.mismatches;
          $display("track_random: %0d beam mismatches by slot %0d", mismatches_logged, s - 1);
        end
      end
      wait_done(slots + 1);
      track_random_counts(slots);
      env.check_sound_counters();
    endtask

    // Draw counts, and the rules of the tracking section on the model's jobs
    function void track_random_counts(int slots);
      int cold = 0;
      int warm = 0;
      int losses = 0;
      int no_energy = 0;
      int sweeps[int];
      int last_loss[int];  // subband of a job that lost track, until its next job
      string offsets = "";
      foreach (env.sound.sets[i]) begin
        cm_sound_set set = env.sound.sets[i];
        int ran = set.completes() ? set.jobs.size() : set.partial_reports;
        if (set.skipped) env.fail($sformatf("stimulus: occasion %0d is skipped for want of a bank", set.occasion));
        for (int j = 0; j < ran && j < set.jobs.size(); j++) begin
          cm_sound_job_result job = set.jobs[j];
          cm_epoch_cfg_t cfg = set.source.cfg;
          if (job.warm) begin
            warm++;
            if (sweeps.exists(job.sweeps)) sweeps[job.sweeps]++;
            else sweeps[job.sweeps] = 1;
          end else cold++;
          losses += job.loss;
          no_energy += job.no_energy;
          env.checks++;
          if (last_loss.exists(job.subband) && job.warm)
            env.fail($sformatf("%s follows a lost job of its subband and must be cold", job.describe()));
          last_loss.delete(job.subband);
          if (job.loss) last_loss[job.subband] = 1;
          if (track_replaced.exists(set.occasion) && job.warm && !job.no_energy &&
              int'(cfg.capture_thr) >= TRACK_LOSS_THR_MIN) begin
            env.checks++;
            if (!job.loss)
              env.fail($sformatf("%s runs warm on a replaced channel at CAPTURE_THR %0d and does not lose track",
                                 job.describe(), cfg.capture_thr));
          end
        end
        // a cut write-back leaves V invalid, so the subband starts over
        if (!set.completes() && ran > 0 && ran <= set.jobs.size()) last_loss[set.jobs[ran-1].subband] = 1;
      end
      foreach (track_write_offsets[o]) offsets = {offsets, $sformatf(" B%0d:%0d", o, track_write_offsets[o])};
      $display("track_random: jobs cold %0d warm %0d (sweeps 1: %0d, 2: %0d, 3: %0d), lost %0d, no energy %0d", cold,
               warm, sweeps.exists(1) ? sweeps[1] : 0, sweeps.exists(2) ? sweeps[2] : 0,
               sweeps.exists(3) ? sweeps[3] : 0, losses, no_energy);
      $display("track_random: commits %0d, restarts %0d (%0d withheld near a job), REFRESH below the count %0d",
               track_commits, track_restarts, track_restarts_dropped, track_refresh_below);
      $display("track_random: second SHADOW2 writes%s, %0d of them after B - 3", offsets, track_late_writes);
      $display("track_random: replacements %0d, silent subbands %0d, stalls %0d, soft resets %0d in a write-back, %0d idle (%0d of them drop a complete set)",
               track_replaced.num(), track_silent, track_stalls, track_wback_resets, track_idle_resets,
               track_abandoned);
      env.checks++;
      if (cold == 0 || warm == 0 || losses == 0 || no_energy == 0 || sweeps.num() < 2)
        env.fail("the run must have cold, warm, lost and no-energy jobs, and warm jobs of two sweep counts");
      env.checks++;
      if (track_restarts == 0 || track_replaced.num() == 0 || track_wback_resets == 0 || track_stalls == 0)
        env.fail("the run must have a restart, a replaced channel, a stall and a soft reset in a write-back");
      if (slots >= 40) begin
        env.checks++;
        if (sweeps.num() < 3 || track_commits < 2 || track_refresh_below == 0 || track_late_writes == 0 ||
            track_idle_resets == 0)
          env.fail("a long run must have warm jobs of every sweep count, two commits, a REFRESH below the count, a SHADOW2 write after B - 3 and an idle soft reset");
      end
    endfunction
