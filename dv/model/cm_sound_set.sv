// ---------------------------------------------------------------------------
// JOB RESULT AND WEIGHT SET
// ---------------------------------------------------------------------------
class cm_sound_job_result;
  int subband;
  int abs_slot;
  int sweeps;
  int shift;  // normalizer exponent e
  bit no_energy;
  bit restart;
  longint trace;
  logic [31:0] eigenvalues[];  // sorted, largest first
  logic [CPX_W-1:0] weights[][];  // [beam][antenna]
  longint unsigned done_early;  // last weight write, earliest and latest
  longint unsigned done_late;
  longint unsigned report_early;  // report burst address, before the bench's lag
  longint unsigned report_late;
  longint avg_re[];  // AVG after the pass, for the NumPy check
  longint avg_im[];

  // tracking
  bit warm;
  bit loss;  // reported, raises track_loss
  longint e_prev;  // capture sums of a warm job, Q1.31
  longint e_best;
  int capture_count;  // m of the previous write-back
  bit clear_pending;  // a clear event fell inside the job
  bit marked;  // its occasion was the first opened after a skip
  bit v_valid_before;  // V valid flag at the decision
  int warm_count;  // jobs since the last cold one, after the decision
  int warm_count_before;
  longint unsigned start_early;  // averaging pass start
  longint unsigned start_late;
  longint unsigned decide_early;  // end of the averaging pass
  longint unsigned decide_late;
  longint unsigned wback_early;  // last V word written, or the last weight write without energy
  longint unsigned wback_late;

  function string describe();
    return $sformatf(
        "occasion %0d subband %0d %s%s%s%s, sweeps %0d%s",
        abs_slot,
        subband,
        warm ? "warm" : "cold",
        marked ? ", first after a skip" : "",
        loss ? ", lost track" : "",
        clear_pending ? ", clear pending" : "",
        sweeps,
        warm ? $sformatf(", E_prev %0d E_best %0d over %0d beams", e_prev, e_best, capture_count) : ""
    );
  endfunction
endclass

// Model state before a set was run, to run it again when a clear event
// turns up after its jobs were computed
class cm_sound_snapshot;
  longint avg_re[SUBBAND_MAX][];
  longint avg_im[SUBBAND_MAX][];
  bit avg_valid[SUBBAND_MAX];
  int warm_count[SUBBAND_MAX];
  longint v_re[SUBBAND_MAX][][];
  longint v_im[SUBBAND_MAX][][];
  bit capture_mask[SUBBAND_MAX][];
  int capture_count[SUBBAND_MAX];
  longint unsigned sequencer_free;
  longint unsigned sequencer_free_late;
  longint unsigned report_taken;
  longint unsigned report_taken_late;
  int skipped;
  int deadlines;
endclass

typedef class cm_sound_set;

// A write to a subband's V valid flag, known to a window of cycles. Write-backs
// belong to the set whose job made them, clear events to none.
class cm_sound_flag_write;
  longint unsigned early;
  longint unsigned late;
  logic [3:0] mask;
  bit value;
  bit unknown;  // a clear event may or may not have landed inside the job
  string what;
  cm_sound_set owner;
endclass

// The jobs of one occasion and when the set goes live. Cycles are those of
// the testbench cycle count, the same as the timing model's.
class cm_sound_set;
  int occasion;
  int d_delay;
  logic [3:0] mask;
  logic [3:0] keep;
  cm_sound_job_result jobs[$];
  longint unsigned close_cycle;
  bit report_open_known;
  longint unsigned report_open;  // report port closed before this cycle, as it stood when the set was first run
  longint unsigned done_early;  // completion window
  longint unsigned done_late;
  int live_slot;  // first slot on the new set, -1 if it switches nothing
  bit deadline;  // not complete at its go-live boundary
  longint unsigned request_early;  // first job's weight-bank request
  longint unsigned request_late;
  longint unsigned alarm_early;  // deadline pulse at the control unit, when deadline is set
  longint unsigned alarm_late;
  bit ambiguous;  // a boundary falls inside the completion window
  bit injected;
  bit skipped;  // no free accumulation bank, no job ran
  longint unsigned bank_free_early;  // accumulation bank released after the last averaging pass
  longint unsigned bank_free_late;
  bit abandoned;  // dropped by a reset before it went live
  longint unsigned abandon_cycle;
  int partial_reports;  // jobs of an abandoned set that reported before the reset
  bit reported;  // reports already checked
  bit superseded;  // late, abandoned whole when a later job needed its bank
  cm_sound_set superseded_by;
  longint unsigned supersede_early;  // deadline pulse of the supersede at the control unit
  longint unsigned supersede_late;
  cm_sound_occasion source;
  cm_sound_snapshot prior;  // model state when it was run

  // Sets that pulse their completion on the sequencer port
  function bit completes();
    if (skipped) return 1'b0;
    if (superseded) return 1'b1;
    return !abandoned || done_late < abandon_cycle;
  endfunction

  // Holds its accumulation bank at a cycle (a reset frees it)
  function bit holds_bank(longint unsigned cycle, bit late_bound);
    longint unsigned free = late_bound ? bank_free_late : bank_free_early;
    if (skipped) return 1'b0;
    if (abandoned && abandon_cycle < free) free = abandon_cycle;
    return free > cycle;
  endfunction

  // Jobs whose report reaches the ring
  function int reports();
    if (reported) return 0;
    return completes() ? jobs.size() : partial_reports;
  endfunction

  function logic [3:0] switched();
    return mask & ~keep;
  endfunction

  function string describe();
    return $sformatf(
        "occasion %0d, D %0d, mask %b keep %b, done in [%0d, %0d], live at slot %0d, deadline %0b%s%s",
        occasion,
        d_delay,
        mask,
        keep,
        done_early,
        done_late,
        live_slot,
        deadline,
        skipped ? ", skipped for want of a bank" : "",
        superseded ? ", superseded" : ""
    );
  endfunction
endclass
