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
  endfunction

  // Hardware or soft reset: the next vector starts a new symbol
  function void reset();
    check_started = 1'b0;
    symbol_open = 1'b0;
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
  // window, so probing both ends and the cycle itself is exact.
  function bit in_hold(longint unsigned cycle);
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
      events[DL_EVENT_SCHED_DROP]++;
      if (debug) $display("DL model %0d: DL vector in a symbol of type %0d dropped", cycle, epoch.symbol_table[slot][symbol]);
      return;
    end
    produce(cycle, data, tag, last, abs_slot, epoch);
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
  endfunction
endclass
