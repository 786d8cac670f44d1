// Transaction-level reference model of the uplink chain.
package cm_model_pkg;
  import cm_pkg::*;

  // ---------------------------------------------------------------------------
  // FIGURES OF THE SPECIFICATION
  // ---------------------------------------------------------------------------
  localparam int unsigned MODEL_L_UL = 112;  // port 0 beat to beam presentation
  localparam int unsigned MODEL_SKEW_WINDOW = 4;  // W, beats of a vector around the port 0 beat
  localparam int unsigned MODEL_BURST = 16;  // B, vectors above the sustained rate in any window
  localparam int unsigned MODEL_DESKEW_DEPTH = 10;  // per-port deskew FIFO, 2W + 2
  localparam int unsigned MODEL_ELASTIC_DEPTH = 32;  // vectors in the elastic buffer
  localparam int unsigned MODEL_FORM_TO_OFFER = 4;  // vector formed to offered to the MAC array
  localparam int unsigned MODEL_L_MAC = 9;  // vector taken to beam beat
  localparam int unsigned MODEL_EGRESS_MIN = 4;  // beam beat to earliest presentation
  localparam int unsigned MODEL_EGRESS_HELD = 130;  // playout RAM, fetched beat and output register
  localparam int unsigned MODEL_COMBINE_SHIFT = 12;  // S = 12 + out_shift

  // ---------------------------------------------------------------------------
  // BEAM BEAT
  // ---------------------------------------------------------------------------
  class cm_beam_beat;
    logic [BEAT_W-1:0] data;
    cm_tag_t tag;
    bit last;
    longint unsigned arrival;
    longint unsigned due;
    longint unsigned earliest;  // beam beat into egress plus its minimum delay
    bit optional;  // may be lost to a reset
    bit live;  // built from a weight set that has gone live
    longint unsigned egress_arrival;  // cycle the beam beat reaches the playout buffer
    int abs_slot;

    function string describe();
      return $sformatf("slot %0d symbol %0d subband %0d subcarrier %0d", tag.slot, tag.symbol, tag.subband,
                       tag.subcarrier);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  class cm_model_epoch;
    cm_epoch_cfg_t cfg;
    cm_sym_type_e symbol_table[SLOTS_PER_FRAME_MAX][SYMBOLS_PER_SLOT];
    longint unsigned first_cycle;  // slot boundary at which it took effect
    int first_slot;  // absolute slot

    function cm_model_epoch copy();
      cm_model_epoch other = new();
      other.cfg = cfg;
      foreach (symbol_table[s, y]) other.symbol_table[s][y] = symbol_table[s][y];
      other.first_cycle = first_cycle;
      other.first_slot  = first_slot;
      return other;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // COMBINE ARITHMETIC
  // ---------------------------------------------------------------------------
  class cm_model_combine;
    static function logic [IQ_W-1:0] round_saturate(longint acc, int shift);
      longint rounded = (acc + (longint'(1) << (shift - 1))) >>> shift;
      if (rounded > 32767) return 16'sh7FFF;
      if (rounded < -32768) return 16'sh8000;
      return IQ_W'(rounded);
    endfunction

    // Known answers worked by hand: gain, conjugation, saturation and the
    // rounding of ties toward plus infinity
    static function int self_check();
      logic [CPX_W-1:0] weight[64];
      logic [CPX_W-1:0] antenna[64];
      int errors = 0;
      foreach (weight[a]) begin
        weight[a]  = '0;
        antenna[a] = '0;
      end
      weight[0]  = {16'sd0, 16'sh7FFF};
      antenna[0] = {16'sd0, 16'sd100};
      if (beam(weight, antenna, 64, 0) != {16'sd0, 16'sd800}) errors++;
      weight[0]  = {16'sh4000, 16'sd0};
      antenna[0] = {16'sd0, 16'sd4096};
      if (beam(weight, antenna, 64, 0) != {-16'sd16384, 16'sd0}) errors++;
      if (beam(weight, antenna, 64, 3) != {-16'sd2048, 16'sd0}) errors++;
      weight[0]  = {16'sd0, 16'sd1};
      antenna[0] = {16'sd0, 16'sd2048};
      if (beam(weight, antenna, 64, 0) != {16'sd0, 16'sd1}) errors++;
      antenna[0] = {16'sd0, -16'sd2048};
      if (beam(weight, antenna, 64, 0) != {16'sd0, 16'sd0}) errors++;
      foreach (weight[a]) begin
        weight[a]  = {16'sd0, 16'sh7FFF};
        antenna[a] = {16'sh8000, 16'sh7FFF};
      end
      if (beam(weight, antenna, 64, 7) != {16'sh8000, 16'sh7FFF}) errors++;
      return errors;
    endfunction

    // z_b = sum_a conj(w_ba) y_a, exact in COMBINE_ACC_W bits
    static function logic [CPX_W-1:0] beam(logic [CPX_W-1:0] weight[64], logic [CPX_W-1:0] antenna[64], int n_ant,
                                           int out_shift);
      longint acc_re = 0;
      longint acc_im = 0;
      for (int a = 0; a < n_ant; a++) begin
        longint w_re = longint'($signed(weight[a][IQ_W-1:0]));
        longint w_im = longint'($signed(weight[a][CPX_W-1:IQ_W]));
        longint y_re = longint'($signed(antenna[a][IQ_W-1:0]));
        longint y_im = longint'($signed(antenna[a][CPX_W-1:IQ_W]));
        acc_re += w_re * y_re + w_im * y_im;
        acc_im += w_re * y_im - w_im * y_re;
      end
      return {
        round_saturate(acc_im, MODEL_COMBINE_SHIFT + out_shift), round_saturate(acc_re, MODEL_COMBINE_SHIFT + out_shift)
      };
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // WEIGHT BANKS
  // ---------------------------------------------------------------------------
  // Two banks per subband. A complete set goes live at the first UL slot
  // boundary s after its completion with s at or after occasion + D, and every
  // vector of slot s or later combines with it. Earlier slots keep the old set.
  class cm_model_weights;
    logic [CPX_W-1:0] bank[SUBBAND_MAX][2][BEAM_MAX][64];
    bit active[SUBBAND_MAX];
    // live sets per subband: first slot and bank
    int live_slot[SUBBAND_MAX][$];
    bit live_bank[SUBBAND_MAX][$];
    int sets_live;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (bank[s, k, b, a]) bank[s][k][b][a] = '0;
      foreach (active[s]) begin
        active[s] = 1'b0;
        live_slot[s].delete();
        live_bank[s].delete();
      end
      sets_live = 0;
    endfunction

    function void write(int subband, int bank_index, int beam, logic [CPX_W-1:0] weights[64]);
      foreach (weights[a]) bank[subband][bank_index][beam][a] = weights[a];
    endfunction

    // Set complete; switch slot already resolved against the slot boundaries
    function void go_live(int slot, logic [3:0] mask, logic [3:0] keep);
      for (int s = 0; s < SUBBAND_MAX; s++) begin
        if (mask[s] && !keep[s]) begin
          active[s] = !active[s];
          live_slot[s].push_back(slot);
          live_bank[s].push_back(active[s]);
        end
      end
      sets_live++;
    endfunction

    function bit is_live(int subband, int abs_slot);
      foreach (live_slot[subband][i]) if (live_slot[subband][i] <= abs_slot) return 1'b1;
      return 1'b0;
    endfunction

    // UL and DL take a set from the same slot
    function void select(int subband, int abs_slot, output logic [CPX_W-1:0] weight[BEAM_MAX][64]);
      int chosen = -1;
      for (int i = 0; i < live_slot[subband].size(); i++) if (live_slot[subband][i] <= abs_slot) chosen = i;
      foreach (weight[b, a]) weight[b][a] = (chosen < 0) ? '0 : bank[subband][live_bank[subband][chosen]][b][a];
    endfunction

    // Change of the antenna count while disabled: both banks of every subband
    // read zero, so the beams and DL antenna outputs stay zero until the first
    // set of the new count goes live
    function void retire();
      foreach (bank[s, k, b, a]) bank[s][k][b][a] = '0;
      foreach (active[s]) begin
        live_slot[s].delete();
        live_bank[s].delete();
      end
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // AIR-INTERFACE TIMING
  // ---------------------------------------------------------------------------
  class cm_model_timing;
    bit scs30 = 1'b1;
    bit aligned;
    longint unsigned frame_start;  // cycle of slot 0 symbol 0 of the current alignment
    int abs_base;  // absolute slot of that frame's slot 0

    function int slots_per_frame();
      return scs30 ? 20 : 10;
    endfunction

    function int slot_cycles();
      return scs30 ? SLOT_30K : SLOT_15K;
    endfunction

    function int symbol_cycles(int symbol);
      if (scs30) return (symbol == 0) ? SYM_LONG_30K : SYM_NORMAL_30K;
      return (symbol == 0 || symbol == 7) ? SYM_LONG_15K : SYM_NORMAL_15K;
    endfunction

    function int symbol_offset(int symbol);
      int offset = 0;
      for (int y = 0; y < symbol; y++) offset += symbol_cycles(y);
      return offset;
    endfunction

    // Frame start of a later pulse against the running counters
    function bit pulse_is_late(longint unsigned start);
      int abs_slot;
      int slot;
      int symbol;
      position(start - 1, abs_slot, slot, symbol);
      return slot == 0;
    endfunction

    function void align(longint unsigned start, int abs_slot_of_start);
      aligned = 1'b1;
      frame_start = start;
      abs_base = abs_slot_of_start;
    endfunction

    // Absolute slot number of the slot holding the cycle
    function int abs_slot_at(longint unsigned cycle);
      longint delta = longint'(cycle) - longint'(frame_start);
      longint slot_index = (delta >= 0) ? delta / slot_cycles() : -((-delta + slot_cycles() - 1) / slot_cycles());
      return abs_base + int'(slot_index);
    endfunction

    function longint unsigned slot_start(int abs_slot);
      return frame_start + longint'(abs_slot - abs_base) * slot_cycles();
    endfunction

    function longint unsigned symbol_start(int abs_slot, int symbol);
      return slot_start(abs_slot) + symbol_offset(symbol);
    endfunction

    function void position(longint unsigned cycle, output int abs_slot, output int slot, output int symbol);
      longint unsigned offset_in_slot;
      abs_slot = abs_slot_at(cycle);
      slot = ((abs_slot - abs_base) % slots_per_frame() + slots_per_frame()) % slots_per_frame();
      offset_in_slot = cycle - slot_start(abs_slot);
      symbol = 0;
      while (symbol < SYMBOLS_PER_SLOT - 1 && offset_in_slot >= longint'(symbol_offset(symbol + 1))) symbol++;
    endfunction
  endclass

  // UPLINK CHAIN
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [63:0] cycle;
    logic [BEAT_W-1:0] data;
    cm_tag_t tag;
    logic last;
    logic mark;  // first port 0 beat after a realignment
  } cm_model_beat_t;

  // One operation of a UL vector in the MAC array
  typedef struct packed {
    logic [63:0] take;
    logic [3:0]  cycles;
    logic        closing;  // one cycle spent closing the open run before the take
  } cm_model_op_t;

  typedef enum int {
    EVENT_TAG,
    EVENT_UNDERRUN,
    EVENT_OVERRUN,
    EVENT_SCHED_DROP,
    EVENT_EGRESS_DROP,
    EVENT_PULSE_EARLY,
    EVENT_PULSE_LATE,
    EVENT_PULSE_MISSING,
    EVENT_NO_BANK,
    EVENT_DEADLINE,
    EVENT_REPORT_DROP,
    EVENT_AXI_ERROR,
    EVENT_KINDS
  } cm_model_event_e;

  // Receives every sounding vector that reaches the MAC array and every run
  // end, in the order of the MAC array
  virtual class cm_sounding_sink;
    pure virtual function void sounding_vector(int abs_slot, cm_epoch_cfg_t cfg, int subband,
                                               logic [CPX_W-1:0] antenna[64], longint unsigned take);
    pure virtual function void run_end(int abs_slot, longint unsigned copy);
    pure virtual function void run_lost();
  endclass

  class cm_model_chain;
    int n_ant_build;
    bit ant64;
    int n_prb;
    int l_ul;
    cm_model_timing timing;
    cm_model_weights weights;
    cm_model_epoch epochs[$];  // oldest first
    bit last_commit_valid;
    int last_commit_slot;
    cm_beam_beat produced[$];  // predicted beam beats, in order
    int events[EVENT_KINDS];  // alarm pulses the design must count
    int formed;
    int passed;
    int combined;
    int sounding;
    int sounding_of[int];  // sounding vectors that reached the MAC array, per absolute slot
    longint unsigned first_drain[int];  // first drain beat of each slot's sounding, per absolute slot
    cm_sounding_sink sounding_sink;  // the sounding model, in testbenches that have one
    int late;  // beats predicted after their due cycle
    int nonzero;  // beats with a beam other than zero
    bit debug;
    bit debug_beats;

    // deskew
    cm_model_beat_t port_queue[4][$];
    bit mark_pending;  // realignment seen, no port 0 beat taken since
    longint unsigned mark_from;
    bit mark_carry;  // marked beat lost, the next formed vector takes the mark

    // tag check
    bit check_started;
    cm_tag_t previous_tag;
    bit symbol_open;
    cm_tag_t open_tag;

    // elastic buffer and scheduler
    longint unsigned taken_cycles[$];  // MAC take cycle of every buffered vector
    longint unsigned mac_free;
    bit keep_ops;  // record every UL operation for the DL arbitration of the TRX model
    cm_model_op_t ops[$];
    longint unsigned drain_free;  // drain registers free from this cycle, one beat a cycle
    bit run_open;
    cm_tag_t run_tag;
    int run_abs_slot;

    function new(int n_ant_build);
      this.n_ant_build = n_ant_build;
      ant64 = (n_ant_build == 64);
      n_prb = PRB_MAX;
      l_ul = MODEL_L_UL;
      timing = new();
      weights = new();
      debug = $test$plusargs("MODEL_DEBUG");
      clear_counts();
      reset();
    endfunction

    function void clear_counts();
      foreach (events[k]) events[k] = 0;
      formed = 0;
      passed = 0;
      combined = 0;
      sounding = 0;
      late = 0;
      nonzero = 0;
    endfunction

    // Hardware or soft reset: work in flight is lost without alarms
    function void reset();
      for (int p = 0; p < 4; p++) port_queue[p].delete();
      mark_pending = 1'b0;
      mark_carry = 1'b0;
      check_started = 1'b0;
      symbol_open = 1'b0;
      taken_cycles.delete();
      ops.delete();
      mac_free = 0;
      drain_free = 0;
      run_open = 1'b0;
      sounding_of.delete();
      first_drain.delete();
      if (sounding_sink != null) sounding_sink.run_lost();
    endfunction

    // The accumulators of a run move to the drain registers in the copy cycle,
    // and the first beat is offered in the cycle after
    function void run_end(int abs_slot, longint unsigned copy);
      drain_free = copy + (n_ant_build * (n_ant_build + 1) + 31) / 32 + 1;
      if (!first_drain.exists(abs_slot)) first_drain[abs_slot] = copy + 1;
      if (sounding_sink != null) sounding_sink.run_end(abs_slot, copy);
    endfunction

    function int n_ant();
      return (n_ant_build == 64 && !ant64) ? 32 : n_ant_build;
    endfunction

    function int n_port_used();
      return (n_ant() + PORT_ANT - 1) / PORT_ANT;
    endfunction

    function int last_subcarrier();
      return SUBCARRIERS_PER_PRB * n_prb - 1;
    endfunction

    function void add_epoch(cm_model_epoch epoch);
      epochs.push_back(epoch);
    endfunction

    // A commit request whose access phase is in cycle a is taken at the first
    // slot boundary B >= a + 3 that lies 8 or more boundaries after the previous
    // commit since enable. Returns the absolute slot of the new epoch.
    function int commit(longint unsigned access, cm_model_epoch epoch);
      int slot = timing.abs_slot_at(access + 3);
      if (timing.slot_start(slot) < access + 3) slot++;
      if (last_commit_valid && slot - last_commit_slot < 8) slot = last_commit_slot + 8;
      epoch.first_slot  = slot;
      epoch.first_cycle = timing.slot_start(slot);
      last_commit_valid = 1'b1;
      last_commit_slot  = slot;
      epochs.push_back(epoch);
      return slot;
    endfunction

    function cm_model_epoch epoch_of(int abs_slot);
      cm_model_epoch chosen = epochs[0];
      foreach (epochs[i]) if (epochs[i].first_slot <= abs_slot) chosen = epochs[i];
      return chosen;
    endfunction

    // Upstream subband plan: PRBs split evenly, the remainder to the first subbands
    function int subband_of(int subcarrier, int n_subband);
      int prb = subcarrier / SUBCARRIERS_PER_PRB;
      int base = n_prb / n_subband;
      int extra = n_prb % n_subband;
      int prb_edge = 0;
      for (int s = 0; s < n_subband; s++) begin
        prb_edge += base + ((s < extra) ? 1 : 0);
        if (prb < prb_edge) return s;
      end
      return n_subband - 1;
    endfunction

    // -------------------------------------------------------------------------
    // DESKEW
    // -------------------------------------------------------------------------
    // Beats taken in cycle c, after step(c)
    function void ul_beat(int port, longint unsigned cycle, logic [BEAT_W-1:0] data, cm_tag_t tag, logic last);
      cm_model_beat_t beat;
      if (port >= n_port_used()) return;
      beat.cycle = cycle;
      beat.data  = data;
      beat.tag   = tag;
      beat.last  = last;
      beat.mark  = 1'b0;
      if (port == 0 && mark_pending && cycle >= mark_from) begin
        beat.mark = 1'b1;
        mark_pending = 1'b0;
      end
      if (port_queue[port].size() >= MODEL_DESKEW_DEPTH) begin
        events[EVENT_OVERRUN]++;
        if (beat.mark) mark_carry = 1'b1;
        if (debug) $display("model %0d: deskew FIFO of port %0d full", cycle, port);
        return;
      end
      port_queue[port].push_back(beat);
      if (debug_beats) $display("model %0d: port %0d beat subcarrier %0d", cycle, port, tag.subcarrier);
    endfunction

    function bit visible(int port, longint unsigned cycle);
      return port_queue[port].size() > 0 && port_queue[port][0].cycle + 2 <= cycle;
    endfunction

    function bit same_beat(cm_model_beat_t a, cm_model_beat_t b);
      return a.tag == b.tag && a.last == b.last;
    endfunction

    // The UL timeline was realigned in this cycle
    function void realign(longint unsigned cycle);
      mark_pending = 1'b1;
      mark_from = cycle;
    endfunction

    function int stale_age(int port);
      return (port == 0) ? MODEL_SKEW_WINDOW + 3 : 2 * MODEL_SKEW_WINDOW + 3;
    endfunction

    function bit same_position(cm_model_beat_t a, cm_model_beat_t b);
      return a.tag.slot == b.tag.slot && a.tag.symbol == b.tag.symbol;
    endfunction

    // Same slot and symbol, lower subcarrier
    function bit behind(cm_model_beat_t head, cm_model_beat_t anchor);
      return same_position(head, anchor) && head.tag.subcarrier < anchor.tag.subcarrier;
    endfunction

    // Later in the same symbol, or the start of a later symbol
    function bit ahead(cm_model_beat_t head, cm_model_beat_t anchor);
      if (same_position(head, anchor)) return head.tag.subcarrier > anchor.tag.subcarrier;
      return head.tag.subcarrier < anchor.tag.subcarrier;
    endfunction

    function void drop_head(int port);
      cm_model_beat_t beat = port_queue[port].pop_front();
      if (beat.mark) mark_carry = 1'b1;
    endfunction

    // Heads are examined once in every cycle
    function void step(longint unsigned cycle);
      bit all_equal;
      bit any_behind = 1'b0;
      int stale_port = -1;
      short_symbol_check(cycle);

      // complete vector
      all_equal = visible(0, cycle);
      for (int p = 1; p < n_port_used() && all_equal; p++)
      all_equal = visible(p, cycle) && same_beat(port_queue[p][0], port_queue[0][0]);
      if (all_equal) begin
        cm_model_beat_t beats[4];
        for (int p = 0; p < 4; p++) beats[p] = '0;
        for (int p = 0; p < n_port_used(); p++) beats[p] = port_queue[p].pop_front();
        vector_formed(beats, cycle);
        return;
      end

      // heads behind the port 0 head
      if (visible(0, cycle)) begin
        for (int p = 1; p < n_port_used(); p++) begin
          if (visible(p, cycle) && behind(port_queue[p][0], port_queue[0][0])) begin
            drop_head(p);
            any_behind = 1'b1;
          end
        end
        if (any_behind) begin
          events[EVENT_UNDERRUN]++;
          if (debug)
            $display("model %0d: heads behind port 0 subcarrier %0d removed", cycle, port_queue[0][0].tag.subcarrier);
          return;
        end
      end

      // stale head
      for (int p = 0; p < n_port_used() && stale_port < 0; p++)
      if (visible(p, cycle) && port_queue[p][0].cycle + stale_age(p) <= cycle) stale_port = p;
      if (stale_port >= 0) begin
        cm_model_beat_t stale_beat = port_queue[stale_port][0];
        bit every_port = 1'b1;
        bit differs = 1'b0;
        for (int p = 0; p < n_port_used(); p++) begin
          if (visible(p, cycle) && !ahead(port_queue[p][0], stale_beat)) begin
            if (!same_beat(port_queue[p][0], stale_beat)) differs = 1'b1;
            drop_head(p);
          end else begin
            every_port = 1'b0;
          end
        end
        if (every_port && differs) events[EVENT_TAG]++;
        else events[EVENT_UNDERRUN]++;
        if (debug)
          $display(
              "model %0d: stale head on port %0d, subcarrier %0d taken %0d, every port %0b, differs %0b",
              cycle,
              stale_port,
              stale_beat.tag.subcarrier,
              stale_beat.cycle,
              every_port,
              differs
          );
      end
    endfunction

    // -------------------------------------------------------------------------
    // TAG CHECK
    // -------------------------------------------------------------------------
    function void short_symbol_check(longint unsigned cycle);
      int abs_slot;
      int slot;
      int symbol;
      if (!symbol_open || !timing.aligned || cycle < timing.frame_start) return;
      timing.position(cycle, abs_slot, slot, symbol);
      if (cycle != timing.symbol_start(abs_slot, symbol) + 16) return;
      if (open_tag.slot != SLOT_W'(slot) || open_tag.symbol != SYMBOL_W'(symbol)) begin
        events[EVENT_UNDERRUN]++;
        symbol_open = 1'b0;
      end
    endfunction

    function void vector_formed(cm_model_beat_t beats[4], longint unsigned cycle);
      cm_tag_t tag = beats[0].tag;
      bit new_symbol;
      bit pass = 1'b1;
      int abs_slot;
      int slot;
      int symbol;
      bit in_frame;
      cm_model_epoch epoch;

      formed++;
      in_frame = timing.aligned && beats[0].cycle >= timing.frame_start;
      if (in_frame) timing.position(beats[0].cycle, abs_slot, slot, symbol);
      else abs_slot = 0;
      epoch = epoch_of(abs_slot);
      new_symbol = !check_started || tag.slot != previous_tag.slot || tag.symbol != previous_tag.symbol ||
          beats[0].mark || mark_carry;
      mark_carry = 1'b0;

      // short symbol ended by a vector that starts a new symbol
      if (symbol_open && new_symbol) begin
        events[EVENT_UNDERRUN]++;
        symbol_open = 1'b0;
      end
      if (!symbol_open) begin
        symbol_open = 1'b1;
        open_tag = tag;
      end
      if (beats[0].last) symbol_open = 1'b0;

      if (!in_frame || tag.slot != SLOT_W'(slot) || tag.symbol != SYMBOL_W'(symbol)) pass = 1'b0;
      if (new_symbol ? (tag.subcarrier != 0) : (tag.subcarrier != previous_tag.subcarrier + 1)) pass = 1'b0;
      if (int'(tag.subcarrier) > last_subcarrier()) pass = 1'b0;
      if (beats[0].last != (int'(tag.subcarrier) == last_subcarrier())) pass = 1'b0;
      if (tag.subband >= epoch.cfg.n_subband) pass = 1'b0;
      if (!new_symbol && tag.subband < previous_tag.subband) pass = 1'b0;
      check_started = 1'b1;
      previous_tag  = tag;
      if (!pass) begin
        events[EVENT_TAG]++;
        if (debug)
          $display(
              "model %0d: tag check fails for slot %0d symbol %0d subcarrier %0d (position %0d/%0d)",
              cycle,
              tag.slot,
              tag.symbol,
              tag.subcarrier,
              slot,
              symbol
          );
        return;
      end
      passed++;
      buffer_write(beats, cycle, abs_slot, slot, symbol, epoch);
    endfunction

    // -------------------------------------------------------------------------
    // ELASTIC BUFFER, SCHEDULER AND COMBINE
    // -------------------------------------------------------------------------
    function void buffer_write(cm_model_beat_t beats[4], longint unsigned formed_cycle, int abs_slot, int slot,
                               int symbol, cm_model_epoch epoch);
      logic [CPX_W-1:0] antenna[64];
      logic [CPX_W-1:0] weight[BEAM_MAX][64];
      longint unsigned write = formed_cycle + MODEL_FORM_TO_OFFER - 1;
      longint unsigned take;
      bit ended;
      cm_sym_type_e kind = epoch.symbol_table[slot][symbol];
      cm_tag_t tag = beats[0].tag;
      cm_beam_beat out;

      // Full when the vectors not taken by the end of the forming cycle, the
      // offered one aside, fill the buffer. The vector formed a cycle earlier
      // is already counted.
      while (taken_cycles.size() > 0 && taken_cycles[0] <= formed_cycle) void'(taken_cycles.pop_front());
      if (taken_cycles.size() >= MODEL_ELASTIC_DEPTH + 1) begin
        events[EVENT_OVERRUN]++;
        if (debug) $display("model %0d: elastic buffer full, subcarrier %0d dropped", formed_cycle, tag.subcarrier);
        return;
      end

      // A vector that ends a run, the open one or its own by the last flag, is
      // taken once the drain registers are free. One that ends the open run
      // and carries the last flag follows a cycle that closes the run alone.
      take  = write + 1;
      if (take < mac_free) take = mac_free;
      ended = run_open && (kind != SYM_UL_SOUND || tag.subband != run_tag.subband || tag.symbol != run_tag.symbol ||
                           abs_slot != run_abs_slot);
      if (ended) begin
        if (take < drain_free) take = drain_free;
        run_end(run_abs_slot, take + 3);
        if (beats[0].last) take++;
        run_open = 1'b0;
      end
      if (kind == SYM_UL_SOUND && beats[0].last && take < drain_free) take = drain_free;
      taken_cycles.push_back(take);
      if (keep_ops) begin
        ops.push_back('{take, (kind == SYM_UL_DATA) ? 4'd2 : (kind == SYM_UL_SOUND) ? 4'd4 : 4'd1,
                        ended && beats[0].last});
      end
      for (int a = 0; a < 64; a++) antenna[a] = (a < n_ant()) ? beats[a/PORT_ANT].data[CPX_W*(a%PORT_ANT)+:CPX_W] : '0;

      case (kind)
        SYM_UL_DATA: mac_free = take + 2;
        SYM_UL_SOUND: begin
          mac_free = take + 4;
          run_open = !beats[0].last;
          run_tag = tag;
          run_abs_slot = abs_slot;
          if (sounding_sink != null)
            sounding_sink.sounding_vector(abs_slot, epoch.cfg, int'(tag.subband), antenna, take);
          if (beats[0].last) run_end(abs_slot, take + 7);
          sounding++;
          if (sounding_of.exists(abs_slot)) sounding_of[abs_slot]++;
          else sounding_of[abs_slot] = 1;
          return;
        end
        default: begin
          mac_free = take + 1;
          events[EVENT_SCHED_DROP]++;
          return;
        end
      endcase

      out = new();
      out.tag = tag;
      out.last = beats[0].last;
      out.arrival = beats[0].cycle;
      out.due = beats[0].cycle + l_ul;
      out.egress_arrival = take + MODEL_L_MAC;
      out.earliest = take + MODEL_L_MAC + MODEL_EGRESS_MIN;
      if (out.earliest > out.due) begin
        out.due = out.earliest;
        late++;
      end
      out.abs_slot = abs_slot;
      out.data = '0;
      weights.select(tag.subband, abs_slot, weight);
      out.live = weights.is_live(tag.subband, abs_slot);
      for (int b = 0; b < n_ant_build / 4; b++) begin
        if (b < int'(epoch.cfg.n_beam))
          out.data[CPX_W*b+:CPX_W] = cm_model_combine::beam(weight[b], antenna, 64, int'(epoch.cfg.out_shift));
      end
      combined++;
      if (out.data != '0) nonzero++;
      produced.push_back(out);
    endfunction
  endclass

endpackage
