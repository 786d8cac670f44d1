// ---------------------------------------------------------------------------
// DL ANTENNA VECTOR
// ---------------------------------------------------------------------------
class cm_dl_vector;
  cm_tag_t tag;
  bit last;
  logic [CPX_W-1:0] antenna[64];
  logic [CPX_W-1:0] layer[BEAM_MAX];
  longint unsigned taken;  // cycle the DL beat was taken
  longint unsigned due;
  int abs_slot;
  int n_beam;
  bit nonzero;
  bit optional;  // may be lost to a reset
  bit precode = 1'b1;  // cleared for a vector the array drops by its symbol type
  longint unsigned arrival;  // cycle it reaches DL egress, 0 until known
  bit late;  // too late for its due cycle, dropped by DL egress
  bit drain_held;  // offered while a UL vector waited for the drain registers

  function string describe();
    return $sformatf("DL slot %0d symbol %0d subband %0d subcarrier %0d", tag.slot, tag.symbol, tag.subband,
                     tag.subcarrier);
  endfunction

  function logic [BEAT_W-1:0] port_data(int port);
    logic [BEAT_W-1:0] beat;
    for (int i = 0; i < PORT_ANT; i++) beat[CPX_W*i+:CPX_W] = antenna[PORT_ANT*port+i];
    return beat;
  endfunction
endclass

typedef enum int {
  DL_EVENT_TAG,
  DL_EVENT_UNDERRUN,
  DL_EVENT_SCHED_DROP,
  DL_EVENT_EGRESS_DROP,
  DL_EVENT_KINDS
} cm_dl_event_e;

// Offer and take cycle of one UL operation
typedef struct {
  longint unsigned take;
  longint unsigned offer;
} cm_ul_offer_t;

// ---------------------------------------------------------------------------
// DL CHAIN
// ---------------------------------------------------------------------------
// Takes every beat accepted on s_dl with its cycle and predicts the antenna
// vector and its due cycle, or the alarm that drops it. Epochs, weights,
// timing and the antenna count are those of the uplink model, because both
// directions share them.
class cm_dl_chain;
  cm_model_chain ul;
  cm_dl_cal cal;
  int advance;  // DL timeline ahead of UL, in cycles
  cm_dl_vector produced[$];
  int events[DL_EVENT_KINDS];
  int taken;
  int passed;
  int precoded;
  int nonzero;
  bit debug;

  // tag check
  bit check_started;
  cm_tag_t previous_tag;
  bit symbol_open;
  cm_tag_t open_tag;
  bit mark_pending;  // realignment seen, no DL beat taken since
  longint unsigned mark_from;

  // MAC array arbitration
  cm_dl_vector offered[$];  // passed vectors not yet taken by the array
  longint unsigned array_free;  // first cycle of the next operation boundary
  longint unsigned schedule_cycle;  // next cycle to arbitrate
  int late;
  cm_ul_offer_t ul_offer[$];  // offer cycle of each operation in ul.ops
  longint unsigned ul_end;  // end of the last UL operation noted, as the UL model has it
  int drain_wait_cycles;  // boundaries idled with a DL vector offered
  int drain_late;  // late vectors among those held by a drain wait
  int drain_limit;  // vectors held by a drain wait and taken in the last cycle still on time
  int drain_past;  // and in the cycle after it

  function new(cm_model_chain ul);
    this.ul = ul;
    cal = new();
    advance = 0;
    debug = $test$plusargs("MODEL_DEBUG");
    clear_counts();
    reset();
  endfunction

  function void clear_counts();
    foreach (events[k]) events[k] = 0;
    taken = 0;
    passed = 0;
    precoded = 0;
    nonzero = 0;
    late = 0;
    drain_wait_cycles = 0;
    drain_late = 0;
    drain_limit = 0;
    drain_past = 0;
  endfunction

  // Hardware or soft reset: the next vector starts a new symbol, and the
  // vectors waiting for the array are lost
  function void reset();
    check_started = 1'b0;
    symbol_open = 1'b0;
    mark_pending = 1'b0;
    offered.delete();
    array_free = 0;
  endfunction

  // The timeline was realigned in this cycle
  function void realign(longint unsigned cycle);
    mark_pending = 1'b1;
    mark_from = cycle;
  endfunction

  function void set_advance(int dl_advance);
    advance = dl_advance * (ul.timing.scs30 ? SYM_NORMAL_30K : SYM_NORMAL_15K);
  endfunction

  // ---------------------------------------------------------------------------
  // DL TIMELINE
  // ---------------------------------------------------------------------------
  function bit position(longint unsigned cycle, output int abs_slot, output int slot, output int symbol);
    abs_slot = 0;
    slot = 0;
    symbol = 0;
    if (!ul.timing.aligned || cycle < ul.timing.frame_start) return 1'b0;
    ul.timing.position(cycle + advance, abs_slot, slot, symbol);
    return 1'b1;
  endfunction

  function longint unsigned slot_start(int abs_slot);
    return ul.timing.slot_start(abs_slot) - advance;
  endfunction

  function longint unsigned symbol_start(int abs_slot, int symbol);
    return ul.timing.symbol_start(abs_slot, symbol) - advance;
  endfunction

  function int slot_in_frame(int abs_slot);
    int n = ul.timing.slots_per_frame();
    return (((abs_slot - ul.timing.abs_base) % n) + n) % n;
  endfunction

  function cm_sym_type_e symbol_type(int abs_slot, int symbol);
    cm_model_epoch epoch = ul.epoch_of(abs_slot);
    return epoch.symbol_table[slot_in_frame(abs_slot)][symbol];
  endfunction

  function bit ul_sounding(longint unsigned cycle);
    int abs_slot;
    int slot;
    int symbol;
    if (!ul.timing.aligned || cycle < ul.timing.frame_start || ul.epochs.size() == 0) return 1'b0;
    ul.timing.position(cycle, abs_slot, slot, symbol);
    return symbol_type(abs_slot, symbol) == SYM_UL_SOUND;
  endfunction

  // DL input is held from DL_HOLD_BEFORE cycles ahead of a UL sounding symbol
  // to DL_HOLD_AFTER cycles past its end. Symbols are far longer than the
  // window, so probing both ends and the cycle itself is exact. Ahead of the
  // frame start the hold is not predicted: the first start has no lead, and
  // the lead of a realignment comes from the pulse.
  function bit in_hold(longint unsigned cycle);
    if (!ul.timing.aligned || cycle < ul.timing.frame_start) return 1'b0;
    return ul_sounding(cycle) || ul_sounding(cycle + DL_HOLD_BEFORE) ||
        (cycle >= DL_HOLD_AFTER && ul_sounding(cycle - DL_HOLD_AFTER));
  endfunction

  // ---------------------------------------------------------------------------
  // TAG CHECK AND SHORT SYMBOLS
  // ---------------------------------------------------------------------------
  // Every cycle, before the beat of that cycle. A beat reaches the check in
  // the cycle after its take, and a vector at the check in the cycle of the
  // 16-cycle timer decides alone.
  function void step(longint unsigned cycle, bit beat_at_check);
    int abs_slot;
    int slot;
    int symbol;
    if (!symbol_open || beat_at_check || !position(cycle, abs_slot, slot, symbol)) return;
    if (cycle != symbol_start(abs_slot, symbol) + DL_SHORT_CHECK) return;
    if (open_tag.slot != SLOT_W'(slot) || open_tag.symbol != SYMBOL_W'(symbol)) begin
      events[DL_EVENT_UNDERRUN]++;
      symbol_open = 1'b0;
      if (debug) $display("DL model %0d: symbol %0d/%0d ended short", cycle, open_tag.slot, open_tag.symbol);
    end
  endfunction

  function void beat(longint unsigned cycle, logic [BEAM_MAX*CPX_W-1:0] data, cm_tag_t tag, logic last);
    bit new_symbol;
    bit pass = 1'b1;
    bit valid;
    int abs_slot;
    int slot;
    int symbol;
    int last_subcarrier = SUBCARRIERS_PER_PRB * ul.n_prb - 1;
    cm_model_epoch epoch;

    taken++;
    valid = position(cycle, abs_slot, slot, symbol);
    epoch = (ul.epochs.size() > 0) ? ul.epoch_of(abs_slot) : null;
    new_symbol = !check_started || tag.slot != previous_tag.slot || tag.symbol != previous_tag.symbol;
    if (mark_pending && cycle >= mark_from) begin
      new_symbol = 1'b1;
      mark_pending = 1'b0;
    end

    if (symbol_open && new_symbol) begin
      events[DL_EVENT_UNDERRUN]++;
      symbol_open = 1'b0;
      if (debug) $display("DL model %0d: symbol %0d/%0d ended short", cycle, open_tag.slot, open_tag.symbol);
    end
    if (!symbol_open) begin
      symbol_open = 1'b1;
      open_tag = tag;
    end
    if (last) symbol_open = 1'b0;

    if (!valid || tag.slot != SLOT_W'(slot) || tag.symbol != SYMBOL_W'(symbol)) pass = 1'b0;
    if (new_symbol ? (tag.subcarrier != 0) : (tag.subcarrier != previous_tag.subcarrier + 1)) pass = 1'b0;
    if (int'(tag.subcarrier) > last_subcarrier) pass = 1'b0;
    if (last != (int'(tag.subcarrier) == last_subcarrier)) pass = 1'b0;
    if (epoch == null || tag.subband >= epoch.cfg.n_subband) pass = 1'b0;
    if (!new_symbol && tag.subband < previous_tag.subband) pass = 1'b0;
    check_started = 1'b1;
    previous_tag  = tag;
    if (!pass) begin
      events[DL_EVENT_TAG]++;
      if (debug)
        $display("DL model %0d: tag check fails for slot %0d symbol %0d subcarrier %0d (DL position %0d/%0d)", cycle,
                 tag.slot, tag.symbol, tag.subcarrier, slot, symbol);
      return;
    end
    passed++;

    if (epoch.symbol_table[slot][symbol] != SYM_DL) begin
      cm_dl_vector dropped = new();
      events[DL_EVENT_SCHED_DROP]++;
      if (debug) $display("DL model %0d: DL vector in a symbol of type %0d dropped", cycle, epoch.symbol_table[slot][symbol]);
      dropped.tag = tag;
      dropped.taken = cycle;
      dropped.precode = 1'b0;
      offered.push_back(dropped);
      return;
    end
    produce(cycle, data, tag, last, abs_slot, epoch);
  endfunction

  // ---------------------------------------------------------------------------
  // MAC ARRAY ARBITRATION
  // ---------------------------------------------------------------------------
  // Called once a cycle after the UL model has formed the vectors of that
  // cycle. A new operation is offered when its vector reaches the head of the
  // elastic buffer, MODEL_FORM_TO_OFFER cycles after forming or at the end of
  // the operation before it, whichever is later. Its take can be later still
  // only because it waits for the drain registers.
  function void note_ul_ops(longint unsigned formed_cycle);
    if (ul_offer.size() > ul.ops.size() || (ul_offer.size() > 0 && ul_offer[0].take != ul.ops[0].take)) begin
      ul_offer.delete();
      ul_end = 0;
    end

    for (int i = ul_offer.size(); i < ul.ops.size(); i++) begin
      cm_ul_offer_t note;
      longint unsigned start = ul.ops[i].take - ul.ops[i].closing;
      note.take  = ul.ops[i].take;
      note.offer = formed_cycle + MODEL_FORM_TO_OFFER;
      if (note.offer < ul_end) note.offer = ul_end;
      if (note.offer > start) note.offer = start;
      ul_offer.push_back(note);
      ul_end = ul.ops[i].take + ul.ops[i].cycles;
    end
  endfunction

  function longint unsigned ul_offer_cycle();
    if (ul_offer.size() > 0 && ul_offer[0].take == ul.ops[0].take) return ul_offer[0].offer;
    return ul.ops[0].take - ul.ops[0].closing;
  endfunction

  // Replays the scheduler over cycles up to the given one. At a free boundary
  // the UL vector goes first, the DL vector otherwise. The UL operations are
  // those of the UL model. Its take cycle is the offer unless the vector
  // waited for the drain registers, and when the UL model has the array busy
  // up to that take, every boundary here lies at or after it, so the choice
  // at each boundary is the same.
  function void schedule(longint unsigned last_cycle);
    while (schedule_cycle <= last_cycle) begin
      longint unsigned c = schedule_cycle;
      bit ul_offered = ul.ops.size() > 0 && ul_offer_cycle() <= c;
      bit dl_offered = offered.size() > 0 && offered[0].taken + DL_OFFER_DELAY <= c;
      schedule_cycle++;
      if (c < array_free) continue;

      // A UL vector that waits for the drain registers counts as offered, so
      // the array idles and the DL vectors keep waiting.
      if (ul_offered && c < ul.ops[0].take - ul.ops[0].closing) begin
        if (dl_offered) begin
          drain_wait_cycles++;
          foreach (offered[i]) if (offered[i].taken + DL_OFFER_DELAY <= c) offered[i].drain_held = 1'b1;
          if (debug) $display("DL model %0d: UL vector waits for the drain registers, DL vector held", c);
        end
        continue;
      end

      // a run that the UL vector does not continue is closed in a cycle of its own
      if (ul_offered && ul.ops[0].closing) begin
        ul.ops[0].closing = 1'b0;
        array_free = c + 1;
      end else if (ul_offered) begin
        array_free = c + ul.ops[0].cycles;
        if (ul_offer.size() > 0 && ul_offer[0].take == ul.ops[0].take) void'(ul_offer.pop_front());
        void'(ul.ops.pop_front());
      end else if (dl_offered) begin
        cm_dl_vector vector = offered.pop_front();
        array_free = c + (vector.precode ? 2 : 1);
        if (vector.precode) begin
          vector.arrival = c + DL_MAC_LATENCY;
          vector.late = 16'(vector.arrival - vector.taken) > 16'(DL_LATENCY - DL_EGRESS_MIN);
          if (vector.drain_held && 16'(vector.arrival - vector.taken) == 16'(DL_LATENCY - DL_EGRESS_MIN)) drain_limit++;
          if (vector.drain_held && 16'(vector.arrival - vector.taken) == 16'(DL_LATENCY - DL_EGRESS_MIN + 1))
            drain_past++;
          if (vector.drain_held)
            $display("DL model %0d: %s held by a drain wait and taken %0d cycles after its beat", c, vector.describe(),
                     c - vector.taken);
          if (vector.late) begin
            late++;
            if (vector.drain_held) drain_late++;
            if (debug)
              $display("DL model %0d: %s taken by the array, too late for its due cycle %0d", c, vector.describe(),
                       vector.due);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PRECODE
  // ---------------------------------------------------------------------------
  function void produce(longint unsigned cycle, logic [BEAM_MAX*CPX_W-1:0] data, cm_tag_t tag, logic last,
                        int abs_slot, cm_model_epoch epoch);
    logic [CPX_W-1:0] weight[BEAM_MAX][64];
    cm_dl_cal_table table_now = cal.table_of(abs_slot);
    cm_dl_vector out = new();
    out.tag = tag;
    out.last = last;
    out.taken = cycle;
    out.due = cycle + DL_LATENCY;
    out.abs_slot = abs_slot;
    out.n_beam = int'(epoch.cfg.n_beam);
    foreach (out.layer[l]) out.layer[l] = data[CPX_W*l+:CPX_W];
    ul.weights.select(tag.subband, abs_slot, weight);
    out.nonzero = 1'b0;
    for (int a = 0; a < 64; a++) begin
      out.antenna[a] = (a < ul.n_ant()) ? cm_dl_precode::antenna(
          weight, out.layer, a, out.n_beam, int'(epoch.cfg.dl_shift), table_now.factor[tag.subband][a]
      ) : '0;
      if (out.antenna[a] != '0) out.nonzero = 1'b1;
    end
    precoded++;
    if (out.nonzero) nonzero++;
    produced.push_back(out);
    offered.push_back(out);
  endfunction
endclass
