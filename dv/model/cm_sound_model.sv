// ---------------------------------------------------------------------------
// SOUNDING CHAIN
// ---------------------------------------------------------------------------
// Occasions in, weight sets out. The ingress model hands over each sounding
// vector that reaches the MAC array and each run end, and a run's vectors
// join their occasion when its drain reaches the covariance store. Each
// subband keeps its own AVG through a cm_jacobi_job. The job cycle count is
// the specification's, so the set completion is known to a window whose width
// covers the hand-offs that the specification leaves open, and the go-live
// slot and the deadline alarm follow from it unless a slot boundary falls
// inside that window.
class cm_sound_model extends cm_sounding_sink;

  int n_build;
  int n_beam_build;
  cm_model_timing timing;
  cm_jacobi_job chain[SUBBAND_MAX];
  cm_sound_occasion occasions[$];  // not yet run, oldest first
  cm_sound_set sets[$];  // every set, oldest first
  cm_sound_occasion closed[$];  // occasions taken for a job run
  longint unsigned sequencer_free;  // end of the last job run, earliest and latest
  longint unsigned sequencer_free_late;
  longint unsigned report_closed_until;  // the report writer's AXI4 port takes nothing before this cycle
  longint unsigned report_taken;  // the last report record taken by the writer, earliest and latest
  longint unsigned report_taken_late;
  int report_slack;  // record offered to record taken, with the port open
  int skipped;  // occasions skipped for want of a bank (no_bank alarms)
  int job_slack = 64;  // per job, sequencer and selector hand-offs
  int deadlines;  // deadline alarms predicted
  int superseded;  // late sets abandoned for a later job, each with a deadline alarm
  bit keep_samples;
  string errors[$];

  // run of the MAC array not yet drained
  cm_antenna_t run_vectors[$];
  int run_slot;
  int run_subband;
  cm_epoch_cfg_t run_cfg;

  // occasions the covariance store has opened, and its newest slot
  int opened_slot[$];
  longint unsigned opened_cycle[$];
  cm_sound_occasion last_opened;  // carries the skip mark to the next occasion
  bit newest_valid;
  int newest_slot;
  bit given_up[int];  // slots whose occasion a soft reset abandoned
  int drained_late;  // runs with beats after the close of their slot
  int late_beats;  // beats dropped for it
  int straddled;  // late runs with beats on both sides of the close
  longint unsigned late_first_beat;  // first beat of the last late run
  bit drain_seen;
  longint unsigned drain_last_beat;  // last beat of the previous run
  int dropped_runs;  // runs of an older slot, or of the newest slot with no occasion left
  int dropped_abandoned;  // of those, runs of a slot whose occasion a soft reset abandoned

  // tracking
  localparam int unsigned TRACK_LATENCY_SLACK = 256;  // transform pipeline beyond its multiply cycles
  localparam int unsigned WBACK_SLACK = 24;  // write-back beyond one V row a cycle
  localparam int unsigned REFRESH_MAX = 256;
  int warm_count[SUBBAND_MAX];  // warm jobs since the last cold one
  longint v_store_re[SUBBAND_MAX][][];  // V written back by the last job with energy
  longint v_store_im[SUBBAND_MAX][][];
  cm_sound_flag_write flag_writes[$];
  bit tracking_seen;  // an occasion with tracking enabled has run
  bit replaying;
  longint unsigned start_pin[string];  // averaging starts seen by the bench, by occasion and subband

  function new(int n_build, cm_model_timing timing);
    super.new();
    this.n_build = n_build;
    this.n_beam_build = n_build / 4;
    this.timing = timing;
    foreach (chain[s]) chain[s] = new(n_build, n_beam_build);
    foreach (warm_count[s]) warm_count[s] = 0;
    sequencer_free = 0;
    sequencer_free_late = 0;
    report_closed_until = 0;
    report_taken = 0;
    report_taken_late = 0;
    report_slack = 8 * (n_build / 2 + 1) + 100;
  endfunction

  // ---------------------------------------------------------------------------
  // RESETS
  // ---------------------------------------------------------------------------
  // Hardware reset: AVG invalid everywhere, nothing in flight, no set pending
  function void hardware_reset(longint unsigned cycle);
    foreach (chain[s]) begin
      chain[s].average.valid = 1'b0;
      chain[s].clear_capture();
    end
    flag_writes.delete();
    foreach (warm_count[s]) warm_count[s] = 0;
    start_pin.delete();
    occasions.delete();
    last_opened = null;
    run_lost();
    forget_slots();
    abandon_pending(cycle);
    sequencer_free = 0;
    sequencer_free_late = 0;
    report_taken = 0;
    report_taken_late = 0;
  endfunction

  // Antenna count change: AVG invalid, contents never used again. The
  // setting only changes while the block is disabled, so the flush at the
  // disable has already abandoned every occasion, job and pending set. The
  // caller retires the active weights. UL16 ignores ANT64.
  function void antenna_change(longint unsigned cycle);
    forget_slots();
    if (n_build != 64) return;
    foreach (chain[s]) chain[s].average.valid = 1'b0;
    add_clear(cycle, cycle, '1, "antenna count change");
  endfunction

  function void forget_slots();
    start_pin.delete();
    opened_slot.delete();
    opened_cycle.delete();
    newest_valid = 1'b0;
  endfunction

  // Soft reset from `cycle`: open and closed occasions, the open run and every
  // set not yet live are dropped. The store keeps its newest slot, so later
  // vectors of an abandoned occasion's slot add nothing. The caller has
  // already applied the AVG passes it let finish.
  function void soft_reset(longint unsigned cycle);
    int kept_slot[$];
    longint unsigned kept_cycle[$];
    foreach (opened_slot[i]) begin
      if (opened_cycle[i] + SOUND_TAKE_SLACK >= cycle && opened_cycle[i] <= cycle + SOUND_TAKE_SLACK)
        errors.push_back($sformatf(
                         "the first drain beat of occasion %0d in cycle %0d is too close to the soft reset in cycle %0d",
                         opened_slot[i],
                         opened_cycle[i],
                         cycle
                         ));
      if (opened_cycle[i] < cycle) begin
        kept_slot.push_back(opened_slot[i]);
        kept_cycle.push_back(opened_cycle[i]);
      end
    end
    opened_slot  = kept_slot;
    opened_cycle = kept_cycle;
    newest_valid = 1'b0;
    foreach (opened_slot[i]) begin
      if (!newest_valid || opened_slot[i] > newest_slot) newest_slot = opened_slot[i];
      newest_valid = 1'b1;
    end
    foreach (occasions[i]) if (occasions[i].open_cycle < cycle) given_up[occasions[i].abs_slot] = 1'b1;
    occasions.delete();
    last_opened = null;
    run_lost();
    abandon_pending(cycle);
    for (int i = flag_writes.size() - 1; i >= 0; i--)
    if (flag_writes[i].owner != null && flag_writes[i].owner.abandoned && flag_writes[i].early >= cycle)
      flag_writes.delete(i);
    sequencer_free = 0;
    sequencer_free_late = 0;
    report_taken = 0;
    report_taken_late = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // FLUSH AT A DISABLE
  // ---------------------------------------------------------------------------
  // Clearing ENABLE flushes from `cycle` as a soft reset does. Slot numbers
  // restart at the enable, so the store forgets its newest slot as well.
  function void disable_flush(longint unsigned cycle);
    cut_jobs(cycle);
    soft_reset(cycle);
    forget_slots();
  endfunction

  // The set whose jobs a flush in `cycle` cuts keeps the jobs that have
  // written their V back. A job in its decomposition keeps the AVG of its
  // averaging pass and loses its report and write-back, a job in its
  // averaging pass clears AVG valid and V valid, and a job in its write-back
  // keeps its report and clears V valid. Later jobs never ran. A job that has
  // written its weights has offered its record, and the writer has started
  // its burst, so the report is written even behind a stalled port.
  function void cut_jobs(longint unsigned cycle);
    int first = -1;
    cm_sound_set set;
    cm_sound_snapshot after;
    logic [3:0] cleared = '0;
    logic [3:0] undone = '0;
    foreach (sets[i]) begin
      if (first >= 0 || sets[i].skipped || sets[i].abandoned || sets[i].injected || sets[i].jobs.size() == 0) continue;
      if (sets[i].jobs[sets[i].jobs.size()-1].wback_late >= cycle) first = i;
    end
    if (first < 0) return;
    set   = sets[first];
    after = (first + 1 < sets.size()) ? sets[first+1].prior : snapshot();
    for (int s = 0; s < SUBBAND_MAX; s++) restore_subband(s, after);
    set.partial_reports = 0;
    foreach (set.jobs[j]) begin
      cm_sound_job_result job = set.jobs[j];
      int s = job.subband;
      if (job.wback_late < cycle) begin
        set.partial_reports = j + 1;
        continue;
      end
      undone[s] = 1'b1;
      restore_subband(s, set.prior);
      if (job.start_early >= cycle) continue;
      if (job.loss)
        errors.push_back($sformatf(
                         "the flush in cycle %0d cuts %s, whose loss the model cannot place", cycle, job.describe()));
      if (job.start_late < cycle && job.decide_early > cycle) begin
        chain[s].average.valid = 1'b0;
        cleared[s] = 1'b1;
        $display("model: the flush in cycle %0d cuts the averaging pass of %s", cycle, job.describe());
      end else if (job.decide_late < cycle && job.done_early > cycle) begin
        chain[s].average.avg_re = job.avg_re;
        chain[s].average.avg_im = job.avg_im;
        chain[s].average.valid = 1'b1;
        warm_count[s] = job.warm ? job.warm_count : job.warm_count_before;
        $display("model: the flush in cycle %0d cuts the decomposition of %s", cycle, job.describe());
      end else if (job.done_late + 1 < cycle && job.wback_early > cycle) begin
        chain[s].average.avg_re = job.avg_re;
        chain[s].average.avg_im = job.avg_im;
        chain[s].average.valid = 1'b1;
        warm_count[s] = job.warm ? job.warm_count : job.warm_count_before;
        cleared[s] = 1'b1;
        set.partial_reports = j + 1;
        $display("model: the flush in cycle %0d cuts the write-back of %s", cycle, job.describe());
      end else begin
        errors.push_back($sformatf(
                         "the flush in cycle %0d falls between the phases of %s (start [%0d, %0d], decision [%0d, %0d], done [%0d, %0d], write-back [%0d, %0d])",
                         cycle,
                         job.describe(),
                         job.start_early,
                         job.start_late,
                         job.decide_early,
                         job.decide_late,
                         job.done_early,
                         job.done_late,
                         job.wback_early,
                         job.wback_late
                         ));
      end
    end
    for (int w = flag_writes.size() - 1; w >= 0; w--)
    if (flag_writes[w].owner == set && (flag_writes[w].mask & undone) != 0) flag_writes.delete(w);

    // a set that switches nothing is dropped as well
    for (int i = first; i < sets.size(); i++) begin
      if (sets[i].skipped || sets[i].abandoned) continue;
      sets[i].abandoned = 1'b1;
      sets[i].abandon_cycle = cycle;
    end
    if (cleared != 0) begin
      cm_sound_flag_write write = new();
      write.early = cycle;
      write.late  = cycle;
      write.mask  = cleared;
      write.value = 1'b0;
      write.what  = "flush at the disable";
      flag_writes.push_back(write);
    end
  endfunction

  function void restore_subband(int s, cm_sound_snapshot state);
    chain[s].average.avg_re = state.avg_re[s];
    chain[s].average.avg_im = state.avg_im[s];
    chain[s].average.valid = state.avg_valid[s];
    warm_count[s] = state.warm_count[s];
    v_store_re[s] = state.v_re[s];
    v_store_im[s] = state.v_im[s];
  endfunction

  function void abandon_pending(longint unsigned cycle);
    foreach (sets[i]) begin
      if (!sets[i].injected && !sets[i].abandoned && sets[i].live_slot != -1) begin
        sets[i].abandoned = 1'b1;
        sets[i].abandon_cycle = cycle;
      end
    end
  endfunction

  // An early or late frame pulse seen in cycle `cycle` abandons the open
  // occasion with its bank and its skip mark. Call it before the timing
  // model moves, because the close of the occasion is that of the old slot.
  function void realign(longint unsigned cycle);
    foreach (occasions[i]) begin
      cm_sound_occasion occasion = occasions[i];
      longint unsigned  close = timing.slot_start(occasion.abs_slot + 1) + SOUND_CLOSE_GUARD;
      if (occasion.open_cycle > cycle + SOUND_TAKE_SLACK || close <= cycle) continue;
      if (occasion.open_cycle + SOUND_TAKE_SLACK >= cycle)
        errors.push_back($sformatf(
                         "the first drain beat of occasion %0d in cycle %0d is too close to the realignment in cycle %0d",
                         occasion.abs_slot,
                         occasion.open_cycle,
                         cycle
                         ));
      if (close <= cycle + SOUND_TAKE_SLACK)
        errors.push_back($sformatf(
                         "the close of occasion %0d in cycle %0d is too close to the realignment in cycle %0d",
                         occasion.abs_slot,
                         close,
                         cycle
                         ));
      given_up[occasion.abs_slot] = 1'b1;
      occasions.delete(i);
      if (last_opened == occasion) last_opened = null;
      $display("model: the realignment in cycle %0d abandons the open occasion %0d", cycle, occasion.abs_slot);
      return;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ACCUMULATION
  // ---------------------------------------------------------------------------
  // A sounding vector taken by the MAC array joins the open run
  virtual function void sounding_vector(int abs_slot, cm_epoch_cfg_t cfg, int subband, logic [CPX_W-1:0] antenna[64],
                                        longint unsigned take);
    cm_antenna_t kept = antenna;
    if (run_vectors.size() > 0 && (abs_slot != run_slot || subband != run_subband))
      errors.push_back($sformatf(
                       "a vector of slot %0d subband %0d joins a run of slot %0d subband %0d",
                       abs_slot,
                       subband,
                       run_slot,
                       run_subband
                       ));
    if (run_vectors.size() == 0) begin
      run_slot = abs_slot;
      run_subband = subband;
      run_cfg = cfg;
    end
    run_vectors.push_back(kept);
  endfunction

  // Soft reset, hardware reset or disable: the open run is abandoned
  virtual function void run_lost();
    run_vectors.delete();
    drain_seen = 1'b0;
  endfunction

  // The run's accumulators are copied in cycle `copy`, and beat w is taken
  // in cycle copy + 1 + w. The store opens an occasion on the first beat of a
  // newer slot, adds the beats of the newest slot to its open occasion, and
  // drops the rest. A slot is closed after the cycle that ends the guard of
  // its next slot start, so a late drain keeps only its beats up to there.
  virtual function void run_end(int abs_slot, longint unsigned copy);
    cm_sound_occasion occasion = null;
    longint unsigned first_beat = copy + 1;
    longint unsigned close = timing.slot_start(run_slot + 1) + SOUND_CLOSE_GUARD;
    int taken = words();
    if (run_vectors.size() == 0) return;
    if (abs_slot != run_slot) errors.push_back($sformatf("a run of slot %0d ends as slot %0d", run_slot, abs_slot));

    // The store stalls the drain for a cycle after two beats of one parity
    // back to back. The MAC array leaves idle cycles between two drains, so
    // that never happens here and beat w is taken in cycle copy + 1 + w.
    if (drain_seen && first_beat == drain_last_beat + 1 && (words() - 1) % 2 == 0)
      errors.push_back($sformatf(
                       "the drain of slot %0d from cycle %0d follows the previous one back to back with a beat of its parity",
                       run_slot,
                       first_beat
                       ));
    drain_seen = 1'b1;
    drain_last_beat = first_beat + longint'(words()) - 1;

    // beats after the close
    if (first_beat > close) taken = 0;
    else if (first_beat + longint'(words()) - 1 > close) taken = int'(close - first_beat) + 1;
    if (taken < words()) begin
      drained_late++;
      late_beats += words() - taken;
      if (taken > 0) straddled++;
      late_first_beat = first_beat;
      $display("model: drain of slot %0d from cycle %0d, %0d of %0d beats before the close in cycle %0d", run_slot,
               first_beat, taken, words(), close);
    end
    if (taken == 0) begin
      run_vectors.delete();
      return;
    end

    if (!newest_valid || run_slot > newest_slot) begin
      occasion = new(n_build, run_slot, run_cfg);
      occasion.open_cycle = first_beat;
      occasion.take_early = first_beat - SOUND_TAKE_SLACK;
      occasion.take_late = first_beat + SOUND_TAKE_SLACK;
      occasion.previous = last_opened;
      last_opened = occasion;
      occasions.push_back(occasion);
      opened_slot.push_back(run_slot);
      opened_cycle.push_back(first_beat);
      newest_valid = 1'b1;
      newest_slot  = run_slot;
    end else if (run_slot == newest_slot) begin
      foreach (occasions[i]) if (occasions[i].abs_slot == run_slot) occasion = occasions[i];
    end
    if (occasion == null) begin
      dropped_runs++;
      if (given_up.exists(run_slot)) dropped_abandoned++;
    end else begin
      foreach (run_vectors[v])
      occasion.add(run_subband, run_vectors[v], keep_samples, (taken == words()) ? -1 : 16 * taken);
    end
    run_vectors.delete();
  endfunction

  function int words();
    return (n_build * (n_build + 1) + 31) / 32;
  endfunction

  // Occasions the store gave up after their first drain beat
  function bit abandoned_slot(int abs_slot);
    return given_up.exists(abs_slot);
  endfunction

  // ---------------------------------------------------------------------------
  // JOB CYCLES
  // ---------------------------------------------------------------------------
  static function int log2_of(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Averaging pass, load, Jacobi and selector, from the averaging start to the
  // last weight write. A warm job puts the transform between the load and the
  // Jacobi start: N^2 multiply cycles in the first phase, 4(P+1) passes of N
  // in the second and the pipeline latency L_trk. The late bound keeps a
  // wider slack for the transform.
  function int job_cycles(int sweeps, bit warm = 1'b0, bit late_bound = 1'b0);
    int n = n_build;
    int words = (n * (n + 1) + 31) / 32;
    int beats = 0;
    int stages = log2_of(n) * (log2_of(n) + 1) / 2;
    int beam_period = SOUND_EIG_READ + 20 + n / 8 + 3;
    int sweep_count = (sweeps == 0) ? 16 : sweeps;
    int front;
    for (int r = 0; r < n; r++) beats += n / 8 - r / 8;
    front = warm ? beats + 7 + transform_cycles() + (late_bound ? TRACK_LATENCY_SLACK : track_latency()) : beats + 7;
    return (words + 12) + front + (sweep_count * sweep_cycles() + SOUND_JAC_TAIL) +
        (stages + 2 + n_beam_build * beam_period);
  endfunction

  // Up to the beam schedule, which is what waits for a free weight bank. The
  // sort runs on jac_sel_done whether the bank is free or not.
  function int job_cycles_to_bank(int sweeps, bit warm = 1'b0, bit late_bound = 1'b0);
    int beam_period = SOUND_EIG_READ + 20 + n_build / 8 + 3;
    return job_cycles(sweeps, warm, late_bound) - n_beam_build * beam_period;
  endfunction

  function int sweep_cycles();
    return (n_build - 1) * SOUND_JAC_STEP;
  endfunction

  // L_trk of the tracking section's cycle counts
  function int track_latency();
    return (n_build == 64) ? 26 : 20;
  endfunction

  function int transform_cycles();
    int processors = n_build / 8;
    return n_build * n_build + 4 * (processors + 1) * n_build;
  endfunction

  function int avg_cycles();
    return (n_build * (n_build + 1) + 31) / 32 + 12;
  endfunction

  // Last weight write to the last V word written back
  function int wback_cycles(bit late_bound);
    return n_build + (late_bound ? WBACK_SLACK : 0);
  endfunction

  // ---------------------------------------------------------------------------
  // ONE OCCASION
  // ---------------------------------------------------------------------------
  // Averaging pass of one subband without the rest of the job, for a soft
  // reset that lands after that pass
  function void average_only(cm_sound_occasion occasion, int subband);
    bit restart;
    void'(chain[subband].average.average(
        occasion.acc_re[subband], occasion.acc_im[subband], int'(occasion.cfg.k_forget), restart
    ));
  endfunction

  function cm_sound_occasion take_occasion(int abs_slot);
    foreach (occasions[i]) begin
      if (occasions[i].abs_slot == abs_slot) begin
        cm_sound_occasion occasion = occasions[i];
        occasions.delete(i);
        closed.push_back(occasion);
        return occasion;
      end
    end
    return null;
  endfunction

  // The previous set that is still waiting to go live at a cycle. A replay
  // looks back in time, so a set made live since still counts there.
  function cm_sound_set pending_at(longint unsigned cycle);
    for (int i = sets.size() - 1; i >= 0; i--) begin
      if (sets[i].live_slot >= 0 && !sets[i].abandoned && (!sets[i].injected || replaying))
        return (timing.slot_start(sets[i].live_slot) > cycle) ? sets[i] : null;
    end
    return null;
  endfunction

  // Runs every job of a closed occasion and schedules its set. close_cycle is
  // the cycle in which the occasion closes (the next slot start plus the guard).
  function cm_sound_set run_occasion(cm_sound_occasion occasion, longint unsigned close_cycle);
    cm_sound_set set = new();
    set.source = occasion;
    set.close_cycle = close_cycle;
    compute_set(set);
    sets.push_back(set);
    return set;
  endfunction

  function void compute_set(cm_sound_set set);
    cm_sound_occasion occasion = set.source;
    longint unsigned close_cycle = set.close_cycle;
    longint unsigned early;
    longint unsigned late;
    int n_subband = int'(occasion.cfg.n_subband);
    int sweeps = int'(occasion.cfg.sweeps);
    int go_live;
    int live_early;
    int live_late;
    cm_sound_set previous = pending_at(close_cycle);

    set.prior = snapshot();
    if (!set.report_open_known) set.report_open = report_closed_until;
    set.report_open_known = 1'b1;
    set.jobs.delete();
    set.skipped = 1'b0;
    set.occasion = occasion.abs_slot;
    set.d_delay = int'(occasion.cfg.d_delay);
    set.mask = '0;
    set.keep = '0;
    if (occasion.cfg.track_en) tracking_seen = 1'b1;
    early = (sequencer_free > close_cycle) ? sequencer_free : close_cycle;
    late  = ((sequencer_free_late > close_cycle) ? sequencer_free_late : close_cycle) + SOUND_TRANSFER_SLACK;

    if (occasion.previous != null && !occasion.previous.bank_known)
      errors.push_back($sformatf(
                       "occasion %0d: the model cannot tell whether occasion %0d before it was skipped",
                       occasion.abs_slot,
                       occasion.previous.abs_slot
                       ));
    occasion.marked = occasion.previous != null && occasion.previous.skipped;
    if (finds_no_bank(occasion)) begin
      set.skipped   = 1'b1;
      set.live_slot = -1;
      skipped++;
      return;
    end

    for (int s = 0; s < n_subband; s++) begin
      cm_sound_job_result job = new();
      cm_sound_set waiting;
      int job_sweeps;
      bit pinned = start_pin.exists(pin_key(occasion.abs_slot, s));
      job.subband  = s;
      job.abs_slot = occasion.abs_slot;
      if (pinned) begin
        longint unsigned pin = start_pin[pin_key(occasion.abs_slot, s)];
        if (pin < early || pin > late)
          errors.push_back($sformatf(
                           "occasion %0d subband %0d: the averaging start seen in cycle %0d is outside the window [%0d, %0d]",
                           occasion.abs_slot,
                           s,
                           pin,
                           early,
                           late
                           ));
        early = pin;
        late  = pin;
      end
      job.start_early  = early;
      job.start_late   = late;
      job.decide_early = pinned ? early + words() : early + avg_cycles();
      job.decide_late  = late + avg_cycles();
      run_job(job, occasion);
      job_sweeps = job.warm ? int'(occasion.cfg.warm_sweeps) : sweeps;
      set.jobs.push_back(job);
      set.mask[s] = 1'b1;
      set.keep[s] = job.no_energy;

      // the last averaging pass releases the accumulation bank
      if (s == n_subband - 1) begin
        set.bank_free_early = early + avg_cycles();
        set.bank_free_late  = late + avg_cycles() + job_slack;
      end

      // the beam schedule waits for a weight bank that no pending set owns
      early += job_cycles_to_bank(job_sweeps, job.warm, 1'b0);
      late += job_cycles_to_bank(job_sweeps, job.warm, 1'b1) + job_slack;
      if (s == 0) begin
        set.request_early = early;
        set.request_late  = late;
      end
      if (!job.no_energy) begin
        waiting = pending_at(early);
        if (waiting != null && waiting.deadline) begin
          if (pending_at(late) != waiting)
            errors.push_back($sformatf(
                             "occasion %0d: the bank request in [%0d, %0d] falls around the late boundary of occasion %0d",
                             occasion.abs_slot,
                             early,
                             late,
                             waiting.occasion
                             ));
          supersede(waiting, set, early, late);
        end else begin
          if (waiting != null && timing.slot_start(waiting.live_slot) + 1 > early)
            early = timing.slot_start(waiting.live_slot) + 1;
          waiting = pending_at(late);
          if (waiting != null && timing.slot_start(waiting.live_slot) + 150 > late)
            late = timing.slot_start(waiting.live_slot) + 150;
        end
      end
      // and for the writer to take the previous job's report record
      if (early < report_taken + 1) early = report_taken + 1;
      if (late < report_taken_late + 2) late = report_taken_late + 2;
      early += job_cycles(job_sweeps, job.warm) - job_cycles_to_bank(job_sweeps, job.warm);
      late += job_cycles(job_sweeps, job.warm) - job_cycles_to_bank(job_sweeps, job.warm);

      job.done_early = early;
      job.done_late = late;

      // the record is offered in the cycle after the last weight write. A
      // closed port holds its burst until it opens, but the address phase
      // can begin before.
      report_taken = ((early + 1 < set.report_open) ? set.report_open : early + 1) + 1;
      report_taken_late = ((late + 1 < set.report_open) ? set.report_open : late + 1) + report_slack;
      job.report_early = early;
      job.report_late = (late + 1 < set.report_open) ? set.report_open + report_slack : late;

      // then the V of a job with energy goes back to the store
      if (!job.no_energy) begin
        early += wback_cycles(1'b0);
        late += wback_cycles(1'b1);
      end
      job.wback_early = early;
      job.wback_late  = late;
      // and the next job starts after it
      if (s + 1 < n_subband && start_pin.exists(pin_key(occasion.abs_slot, s + 1))) begin
        longint unsigned next = start_pin[pin_key(occasion.abs_slot, s+1)];
        if (job.wback_late >= next) job.wback_late = next - 1;
      end
      write_back(job, set);
    end
    set.done_early = set.jobs[n_subband-1].done_early;
    set.done_late = late;
    sequencer_free = early;
    sequencer_free_late = late;

    // go-live slot: at or after occasion + D, and the first boundary after completion
    go_live = occasion.abs_slot + set.d_delay;
    live_early = go_live;
    while (timing.slot_start(live_early) <= set.done_early) live_early++;
    live_late = go_live;
    while (timing.slot_start(live_late) <= late) live_late++;
    set.deadline = (timing.slot_start(go_live) <= late);
    // a first job that starts inside the go-live slot moves the alarm to its own start
    set.alarm_early = timing.slot_start(go_live) + 1;
    if (set.request_early + 1 > set.alarm_early) set.alarm_early = set.request_early + 1;
    set.alarm_late = timing.slot_start(go_live) + 1;
    if (set.request_late + 1 > set.alarm_late) set.alarm_late = set.request_late + 1;
    set.alarm_late += SOUND_ALARM_LAG;
    set.ambiguous = (live_early != live_late) || ((timing.slot_start(go_live) <= set.done_early) != set.deadline);
    set.live_slot = (set.switched() == 0) ? -1 : live_late;
    if (set.deadline) deadlines++;
    if (set.ambiguous)
      errors.push_back($sformatf(
                       "occasion %0d: a slot boundary falls inside the completion window [%0d, %0d]",
                       occasion.abs_slot,
                       set.done_early,
                       late
                       ));
    if (previous != null && previous.live_slot >= 0 && set.live_slot >= 0 && set.live_slot < previous.live_slot)
      errors.push_back($sformatf("occasion %0d would go live before the previous set", occasion.abs_slot));
  endfunction

  // A job that needs the bank of a set that has already missed its go-live
  // slot abandons that whole set and goes on. The supersede counter and the
  // deadline alarm record it.
  function void supersede(cm_sound_set late_set, cm_sound_set set, longint unsigned early, longint unsigned late);
    late_set.superseded = 1'b1;
    late_set.superseded_by = set;
    late_set.abandoned = 1'b1;
    late_set.abandon_cycle = late;
    late_set.supersede_early = early;
    late_set.supersede_late = late + SOUND_ALARM_LAG;
    superseded++;
    deadlines++;
    $display("model: occasion %0d supersedes the late set of occasion %0d in [%0d, %0d]", set.source.abs_slot,
             late_set.occasion, early, late);
  endfunction

  // A bank is taken at the first drain beat, and both may still be held
  function bit finds_no_bank(cm_sound_occasion occasion);
    int busy_early = 0;
    int busy_late = 0;
    string holders = "";
    foreach (sets[i]) begin
      busy_early += sets[i].holds_bank(occasion.take_late, 1'b0);
      busy_late += sets[i].holds_bank(occasion.take_early, 1'b1);
      if (sets[i].holds_bank(occasion.take_early, 1'b1))
        holders = {
          holders,
          $sformatf(" %0d (free in [%0d, %0d])", sets[i].occasion, sets[i].bank_free_early, sets[i].bank_free_late)
        };
    end
    if (holders != "" && !replaying)
      $display(
          "model: occasion %0d takes a bank in [%0d, %0d] with banks held by occasion%s",
          occasion.abs_slot,
          occasion.take_early,
          occasion.take_late,
          holders
      );
    if ((busy_early >= 2) != (busy_late >= 2))
      errors.push_back(
          $sformatf("occasion %0d: a bank release falls inside the window of its first drain beat", occasion.abs_slot
          ));
    occasion.bank_known = 1'b1;
    occasion.skipped = busy_late >= 2;
    return occasion.skipped;
  endfunction

  // ---------------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------------
  // Cold or warm at the end of the averaging pass, then the job itself. The
  // report's sweep count is the one the Jacobi array ran.
  function void run_job(cm_sound_job_result job, cm_sound_occasion occasion);
    int s = job.subband;
    bit unknown;
    bit restart = !chain[s].average.valid;
    job.v_valid_before = v_valid_at(s, job.decide_early, job.decide_late, unknown);
    if (unknown && occasion.cfg.track_en)
      errors.push_back($sformatf(
                       "occasion %0d subband %0d: a write of the V valid flag falls inside the window [%0d, %0d] of the decision",
                       occasion.abs_slot,
                       s,
                       job.decide_early,
                       job.decide_late
                       ));
    job.marked = occasion.marked;
    job.warm = occasion.cfg.track_en && !occasion.marked && job.v_valid_before && !restart &&
        (warm_count[s] < int'(occasion.cfg.refresh));
    if (job.warm) begin
      if (warm_count[s] < REFRESH_MAX) warm_count[s]++;
      job.capture_count = chain[s].count;
      chain[s].run_warm(occasion.acc_re[s], occasion.acc_im[s], int'(occasion.cfg.k_forget),
                        int'(occasion.cfg.warm_sweeps), int'(occasion.cfg.n_beam), int'(occasion.cfg.capture_thr),
                        v_store_re[s], v_store_im[s]);
      job.loss   = chain[s].loss;
      job.e_prev = chain[s].e_prev;
      job.e_best = chain[s].e_best;
      foreach (chain[s].errors[i])
        errors.push_back($sformatf("occasion %0d subband %0d: %s", occasion.abs_slot, s, chain[s].errors[i]));
      chain[s].errors.delete();
      job.sweeps = int'(occasion.cfg.warm_sweeps);
    end else begin
      chain[s].run(occasion.acc_re[s], occasion.acc_im[s], int'(occasion.cfg.k_forget), int'(occasion.cfg.sweeps),
                   int'(occasion.cfg.n_beam));
      job.loss   = 1'b0;
      job.sweeps = int'(occasion.cfg.sweeps);
    end
    job.warm_count = warm_count[s];
    job.warm_count_before = warm_count[s] - ((job.warm && warm_count[s] > 0) ? 1 : 0);
    job.shift = chain[s].normalizer.shift;
    job.no_energy = chain[s].normalizer.no_energy;
    job.restart = chain[s].restart;
    job.trace = chain[s].trace;
    job.eigenvalues = chain[s].selector.eigenvalues;
    job.weights = new[n_beam_build];
    foreach (job.weights[b]) begin
      job.weights[b] = new[64];
      foreach (job.weights[b][a]) job.weights[b][a] = (a < n_build) ? chain[s].selector.weights[b][a] : '0;
    end
    job.avg_re = chain[s].average.avg_re;
    job.avg_im = chain[s].average.avg_im;
    if (!replaying) $display("model: %s", job.describe());
  endfunction

  // A job with energy writes its V back and sets the flag unless it lost
  // track or a clear event came after its decision. A lost job clears the
  // flag at jac done even without energy. Only a cold job that writes its V
  // back restarts the warm count, so a cold job without energy leaves it.
  function void write_back(cm_sound_job_result job, cm_sound_set set);
    int s = job.subband;
    bit unknown;
    job.clear_pending = clear_inside(s, job.decide_early, job.decide_late, job.wback_early, job.wback_late, unknown);
    if (job.loss) add_write(s, job.decide_early, job.wback_late, 1'b0, 1'b0, "tracking loss", set);
    if (job.no_energy) return;
    if (!job.warm) warm_count[s] = 0;
    v_store_re[s] = chain[s].jacobi.v_re;
    v_store_im[s] = chain[s].jacobi.v_im;
    add_write(s, job.wback_early, job.wback_late, !job.loss && !job.clear_pending, unknown, "write-back", set);
  endfunction

  function void add_write(int s, longint unsigned early, longint unsigned late, bit value, bit unknown, string what,
                          cm_sound_set owner);
    cm_sound_flag_write write = new();
    write.early = early;
    write.late = late;
    write.mask = 4'b1 << s;
    write.value = value;
    write.unknown = unknown;
    write.what = what;
    write.owner = owner;
    flag_writes.push_back(write);
  endfunction

  // The flag of subband s over a window: the last write before it. A write
  // inside the window makes the value unknown unless it writes the same.
  function bit v_valid_at(int s, longint unsigned early, longint unsigned late, output bit unknown);
    bit value = 1'b0;
    bit found = 1'b0;
    longint unsigned latest = 0;
    unknown = 1'b0;
    foreach (flag_writes[i]) begin
      cm_sound_flag_write write = flag_writes[i];
      if (!write.mask[s] || write.late >= early) continue;
      if (!found || write.early >= latest) begin
        value   = write.value;
        unknown = write.unknown;
        latest  = write.early;
        found   = 1'b1;
      end
    end
    foreach (flag_writes[i]) begin
      cm_sound_flag_write write = flag_writes[i];
      if (write.mask[s] && write.late >= early && write.early <= late && (write.value != value || write.unknown))
        unknown = 1'b1;
    end
    return value;
  endfunction

  // A clear event after the job's decision and up to its last V word sets
  // its clear-pending bit. One in the decision cycle or before it has
  // already made the job cold and leaves the bit clear.
  function bit clear_inside(int s, longint unsigned decide_early, longint unsigned decide_late,
                            longint unsigned end_early, longint unsigned end_late, output bit unknown);
    bit landed = 1'b0;
    unknown = 1'b0;
    foreach (flag_writes[i]) begin
      cm_sound_flag_write write = flag_writes[i];
      if (write.owner != null || !write.mask[s]) continue;
      if (write.early > decide_late && write.late <= end_early) landed = 1'b1;
      else if (!(write.late <= decide_early || write.early > end_late)) unknown = 1'b1;
    end
    return landed;
  endfunction

  // Clear events of the V valid flags: the restart pulse, AVG valid clears
  // and a soft reset in a write-back. Jobs already computed that the event
  // may change are computed again.
  function void add_clear(longint unsigned early, longint unsigned late, logic [3:0] mask, string what);
    cm_sound_flag_write write = new();
    write.early = early;
    write.late  = late;
    write.mask  = mask;
    write.value = 1'b0;
    write.what  = what;
    flag_writes.push_back(write);
    $display("model: %s clears V valid of subbands %b in cycles [%0d, %0d]", what, mask, early, late);
    revise(early, what);
  endfunction

  // Restart pulse of a commit taken at the leading boundary in cycle `boundary`
  function void restart_at(longint unsigned boundary);
    add_clear(boundary - 2, boundary + 1, '1, "restart");
  endfunction

  // Restart pulse of a request that completes while the block is disabled,
  // two cycles after the access phase of its COMMIT write
  function void restart_disabled(longint unsigned access);
    add_clear(access + 2, access + 3, '1, "restart committed while disabled");
  endfunction

  // The averaging start of a job as the bench saw it. The model then times
  // that job from the cycle, and the job before it ends ahead of it.
  function void pin_start(int abs_slot, int subband, longint unsigned cycle);
    start_pin[pin_key(abs_slot, subband)] = cycle;
  endfunction

  static function string pin_key(int abs_slot, int subband);
    return $sformatf("%0d/%0d", abs_slot, subband);
  endfunction

  // The rule for a job of subband s whose averaging pass starts at `cycle`
  function bit would_be_warm(int s, cm_epoch_cfg_t cfg, longint unsigned cycle);
    bit unknown;
    bit valid = v_valid_at(s, cycle, cycle + avg_cycles(), unknown);
    return cfg.track_en && valid && !unknown && chain[s].average.valid && (warm_count[s] < int'(cfg.refresh));
  endfunction

  // A soft reset in the write-back of job `cut` of an abandoned set: the jobs
  // after it never ran, and its subband's flag is cleared
  function void writeback_cut(cm_sound_set set, int cut, longint unsigned cycle);
    logic [3:0] later = '0;
    for (int j = cut; j < set.jobs.size(); j++) later[set.jobs[j].subband] = 1'b1;
    for (int j = cut + 1; j < set.jobs.size(); j++) begin
      int s = set.jobs[j].subband;
      chain[s].average.avg_re = set.prior.avg_re[s];
      chain[s].average.avg_im = set.prior.avg_im[s];
      chain[s].average.valid = set.prior.avg_valid[s];
      warm_count[s] = set.prior.warm_count[s];
      v_store_re[s] = set.prior.v_re[s];
      v_store_im[s] = set.prior.v_im[s];
      chain[s].mask = set.prior.capture_mask[s];
      chain[s].count = set.prior.capture_count[s];
    end
    for (int w = flag_writes.size() - 1; w >= 0; w--) begin
      if (flag_writes[w].owner == set && (flag_writes[w].mask & later) != 0) flag_writes.delete(w);
    end
    if (!set.jobs[cut].warm) warm_count[set.jobs[cut].subband] = set.jobs[cut].warm_count_before;
    // the cut write-back stores no capture mask
    chain[set.jobs[cut].subband].mask = set.prior.capture_mask[set.jobs[cut].subband];
    chain[set.jobs[cut].subband].count = set.prior.capture_count[set.jobs[cut].subband];
    set.partial_reports = cut + 1;
    add_clear(cycle, cycle, 4'b1 << set.jobs[cut].subband, "soft reset in the write-back");
  endfunction

  // Soft reset inside the averaging pass of subband s
  function void avg_cleared(int s, longint unsigned cycle);
    chain[s].average.valid = 1'b0;
    add_clear(cycle, cycle, 4'b1 << s, "soft reset in the averaging pass");
  endfunction

  function cm_sound_snapshot snapshot();
    cm_sound_snapshot state = new();
    foreach (chain[s]) begin
      state.avg_re[s] = chain[s].average.avg_re;
      state.avg_im[s] = chain[s].average.avg_im;
      state.avg_valid[s] = chain[s].average.valid;
      state.warm_count[s] = warm_count[s];
      state.v_re[s] = v_store_re[s];
      state.v_im[s] = v_store_im[s];
      state.capture_mask[s] = chain[s].mask;
      state.capture_count[s] = chain[s].count;
    end
    state.sequencer_free = sequencer_free;
    state.sequencer_free_late = sequencer_free_late;
    state.report_taken = report_taken;
    state.report_taken_late = report_taken_late;
    state.skipped = skipped;
    state.deadlines = deadlines;
    return state;
  endfunction

  function void restore(cm_sound_snapshot state);
    foreach (chain[s]) begin
      chain[s].average.avg_re = state.avg_re[s];
      chain[s].average.avg_im = state.avg_im[s];
      chain[s].average.valid = state.avg_valid[s];
      warm_count[s] = state.warm_count[s];
      v_store_re[s] = state.v_re[s];
      v_store_im[s] = state.v_im[s];
      chain[s].mask = state.capture_mask[s];
      chain[s].count = state.capture_count[s];
    end
    sequencer_free = state.sequencer_free;
    sequencer_free_late = state.sequencer_free_late;
    report_taken = state.report_taken;
    report_taken_late = state.report_taken_late;
    skipped = state.skipped;
    deadlines = state.deadlines;
  endfunction

  // Sets with a job that ends after the event are run again from the first of
  // them. Without tracking every job is cold whatever the flags say, so only
  // the write-backs that the event lands in are corrected.
  function void revise(longint unsigned from, string what);
    int first = -1;
    cm_sound_set redo[$];
    foreach (sets[i]) begin
      if (first >= 0 || sets[i].skipped || sets[i].abandoned || sets[i].jobs.size() == 0) continue;
      if (sets[i].jobs[sets[i].jobs.size()-1].wback_late >= from) first = i;
    end
    if (first < 0) return;
    if (!tracking_seen) begin
      for (int i = first; i < sets.size(); i++) begin
        foreach (sets[i].jobs[j]) begin
          cm_sound_job_result job = sets[i].jobs[j];
          bit unknown;
          job.clear_pending =
              clear_inside(job.subband, job.decide_early, job.decide_late, job.wback_early, job.wback_late, unknown);
          foreach (flag_writes[w])
          if (flag_writes[w].owner == sets[i] && flag_writes[w].what == "write-back" &&
                flag_writes[w].mask[job.subband]) begin
            flag_writes[w].value   = !job.loss && !job.clear_pending;
            flag_writes[w].unknown = unknown;
          end
        end
      end
      return;
    end
    for (int i = first; i < sets.size(); i++) begin
      if (sets[i].injected || sets[i].abandoned || sets[i].source == null) begin
        errors.push_back(
            $sformatf("the %s in cycle %0d comes after occasion %0d is live or abandoned", what, from, sets[i].occasion
            ));
        return;
      end
    end
    restore(sets[first].prior);
    for (int i = first; i < sets.size(); i++) redo.push_back(sets[i]);
    foreach (sets[i]) begin
      foreach (redo[r]) begin
        if (sets[i].superseded && sets[i].superseded_by == redo[r]) begin
          sets[i].superseded = 1'b0;
          sets[i].abandoned = 1'b0;
          sets[i].superseded_by = null;
          superseded--;
        end
      end
    end
    while (sets.size() > first) void'(sets.pop_back());
    for (int w = flag_writes.size() - 1; w >= 0; w--) begin
      bit owned = 1'b0;
      foreach (redo[i]) if (flag_writes[w].owner == redo[i]) owned = 1'b1;
      if (owned) flag_writes.delete(w);
    end
    $display("model: the %s runs occasion %0d and %0d later ones again", what, redo[0].occasion, redo.size() - 1);
    replaying = 1'b1;
    foreach (redo[i]) begin
      bit was_skipped = redo[i].skipped;
      int was_live = redo[i].live_slot;
      compute_set(redo[i]);
      sets.push_back(redo[i]);
      if (redo[i].skipped != was_skipped)
        errors.push_back($sformatf("occasion %0d: the %s changes whether it is skipped", redo[i].occasion, what));
      foreach (redo[i].jobs[j]) $display("model: again %s", redo[i].jobs[j].describe());
      if (redo[i].live_slot != was_live)
        $display(
            "model: occasion %0d now goes live at slot %0d instead of %0d",
            redo[i].occasion,
            redo[i].live_slot,
            was_live
        );
    end
    replaying = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // ALARM COUNTS
  // ---------------------------------------------------------------------------
  // Deadline and no_bank pulses that must and that may have reached the
  // alarm counters before a cycle. An occasion not yet run may still be
  // skipped, so an open one counts as a possible no_bank.
  function void alarm_bounds(longint unsigned cycle, output int deadline_min, output int deadline_max,
                             output int no_bank_min, output int no_bank_max);
    deadline_min = 0;
    deadline_max = 0;
    no_bank_min  = 0;
    no_bank_max  = 0;
    foreach (sets[i]) begin
      cm_sound_set set = sets[i];
      if (set.completes() && set.deadline) begin
        deadline_min += (set.alarm_late < cycle);
        deadline_max += (set.alarm_early < cycle);
      end
      if (set.superseded) begin
        deadline_min += (set.supersede_late < cycle);
        deadline_max += (set.supersede_early < cycle);
      end
      if (set.skipped) begin
        no_bank_min += (set.source.take_late + SOUND_ALARM_LAG < cycle);
        no_bank_max += (set.source.take_early < cycle);
      end
    end
    foreach (occasions[i]) no_bank_max += (occasions[i].vectors.sum() > 0 && occasions[i].open_cycle < cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // ACTIVATION
  // ---------------------------------------------------------------------------
  // Writes the switched subbands into the inactive banks of the chain model
  // and makes them live from the set's slot. Call it after every vector of an
  // older slot has been formed and before the first of the live slot.
  function void inject(cm_model_weights weights, cm_sound_set set);
    logic [CPX_W-1:0] beam[64];
    logic [3:0] switched = set.switched();
    foreach (set.jobs[j]) begin
      int s = set.jobs[j].subband;
      if (!switched[s]) continue;
      for (int b = 0; b < n_beam_build; b++) begin
        foreach (beam[a]) beam[a] = set.jobs[j].weights[b][a];
        weights.write(s, !weights.active[s], b, beam);
      end
    end
    weights.go_live(set.live_slot, set.mask, set.keep);
    set.injected = 1'b1;
  endfunction

endclass
