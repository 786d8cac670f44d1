// Downlink stimulus, monitors and scoreboard of the TRX testbench.
package cm_trx_tb_pkg;
  import cm_pkg::*;
  import cm_model_pkg::*;
  import cm_dl_pkg::*;
  import cm_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // DL STIMULUS
  // ---------------------------------------------------------------------------
  class cm_dl_beat;
    longint unsigned cycle;  // earliest cycle to offer it
    logic [BEAM_MAX*CPX_W-1:0] data;
    cm_tag_t tag;
    bit last;
  endclass

  // Offers planned beats from their cycle on and holds each until it is
  // taken, because s_dl is a back-pressured port
  class cm_dl_driver;
    virtual cm_dl_in_if vif;
    virtual cm_sys_if sys;
    cm_dl_beat queue[$];
    bit presenting;
    longint unsigned offered_from;  // cycle the presented beat was first offered
    longint unsigned last_taken;
    longint unsigned last_planned;
    longint unsigned waits;  // cycles with tvalid high and tready low

    function new(virtual cm_dl_in_if vif, virtual cm_sys_if sys);
      this.vif = vif;
      this.sys = sys;
    endfunction

    function void add(cm_dl_beat beat);
      queue.push_back(beat);
      if (beat.cycle > last_planned) last_planned = beat.cycle;
    endfunction

    // Drops every planned beat but the one on the port, which a source must hold
    function void flush();
      while (queue.size() > (presenting ? 1 : 0)) void'(queue.pop_back());
    endfunction

    function int pending();
      return queue.size();
    endfunction

    task run();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tuser  <= '0;
      vif.tlast  <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (presenting && vif.tvalid === 1'b1) begin
          if (vif.tready === 1'b1) begin
            presenting = 1'b0;
            last_taken = sys.cycle;
            void'(queue.pop_front());
          end else begin
            waits++;
          end
        end
        if (!presenting && queue.size() > 0 && queue[0].cycle <= sys.cycle + 1) begin
          vif.tvalid <= 1'b1;
          vif.tdata <= queue[0].data;
          vif.tuser <= queue[0].tag;
          vif.tlast <= queue[0].last;
          presenting = 1'b1;
          offered_from = sys.cycle + 1;
        end else if (!presenting) begin
          vif.tvalid <= 1'b0;
        end
      end
    endtask
  endclass

  // Hands every DL beat taken to the model, runs its short-symbol timer and
  // checks the hold window around UL sounding symbols
  class cm_dl_in_monitor;
    virtual cm_dl_in_if vif;
    virtual cm_sys_if sys;
    cm_dl_chain model;
    bit enabled;  // model follows the port
    bit check_hold;
    longint unsigned beats;
    longint unsigned hold_cycles;  // cycles inside a hold window
    longint unsigned hold_errors;
    longint unsigned stalls_outside_hold;  // tvalid high, tready low, outside the hold
    longint unsigned taken_cycles[$];  // every transfer, for directed checks

    function new(virtual cm_dl_in_if vif, virtual cm_sys_if sys, cm_dl_chain model);
      this.vif = vif;
      this.sys = sys;
      this.model = model;
    endfunction

    // tready is a flop: it is low in every cycle that follows a cycle of the hold
    task run();
      bit beat_before = 1'b0;
      forever begin
        bit beat_now;
        bit hold;
        @(posedge vif.clk);
        beat_now = vif.tvalid === 1'b1 && vif.tready === 1'b1;
        if (enabled) model.step(sys.cycle, beat_before);
        // two cycles behind, so that every UL and DL offer of a cycle is known before it is arbitrated
        if (sys.cycle >= 2) model.schedule(sys.cycle - 2);
        beat_before = beat_now;
        if (beat_now) begin
          beats++;
          taken_cycles.push_back(sys.cycle);
          if (enabled) model.beat(sys.cycle, vif.tdata, vif.tuser, vif.tlast);
        end
        if (!check_hold) continue;
        hold = sys.cycle > 0 && model.in_hold(sys.cycle - 1);
        if (hold) hold_cycles++;
        if (hold && vif.tready === 1'b1) begin
          hold_errors++;
          if (hold_errors <= 5) $error("s_dl_tready high at cycle %0d, after a cycle of the hold around a UL sounding symbol",
                                       sys.cycle);
        end
        if (!hold && vif.tvalid === 1'b1 && vif.tready !== 1'b1) stalls_outside_hold++;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // DL SCOREBOARD
  // ---------------------------------------------------------------------------
  // One observed antenna vector: the beat of every active port
  class cm_dl_seen;
    logic [BEAT_W-1:0] data[DL_PORTS];
    cm_tag_t tag[DL_PORTS];
    logic last[DL_PORTS];
    longint unsigned presented[DL_PORTS];
    longint unsigned taken[DL_PORTS];
  endclass

  class cm_dl_scoreboard;
    cm_dl_vector expected[$];
    int n_port_used = DL_PORTS;
    int compared;
    int compared_nonzero;
    int mismatches;
    int unexpected;
    int missing;
    int on_time;
    int egress_drops;  // predicted from the stall pattern
    int late_drops;  // predicted from the array arbitration
    int egress_capacity;  // antenna vectors held in egress, 0 if not predicted
    longint unsigned last_complete;
    bit any_complete;
    int min_nonzero_percent = 50;
    int min_compared = 100;
    string cases[$];
    int max_report = 20;
    bit keep_record;  // every compared vector with its cycles, for directed checks
    longint unsigned record_arrival[$];
    longint unsigned record_taken[$];
    longint unsigned record_due[$];
    longint unsigned record_presented[$];
    longint unsigned record_complete[$];
    bit keep_seen;  // keep every matching vector with its layer 0
    logic [DL_PORTS*BEAT_W-1:0] seen_data[$];  // antenna a at bits [32a+31:32a]
    logic [CPX_W-1:0] seen_layer[$];

    function void note(string text);
      if (mismatches <= max_report) begin
        $error("%s", text);
        cases.push_back(text);
      end
    endfunction

    function void expect_vector(cm_dl_vector vector);
      expected.push_back(vector);
    endfunction

    // A reset meets the output. A vector already on the ports stays after a
    // soft reset and may vanish with a hardware reset. A later vector that
    // could be presented up to cycle lose may or may not leave, and the rest
    // are lost. A vector held behind a stalled port is never presented.
    function void cut(longint unsigned lose, bit hardware, bit in_progress);
      cm_dl_vector kept[$];
      longint unsigned next_free = any_complete ? last_complete + 1 : 0;
      foreach (expected[i]) begin
        longint unsigned at = (expected[i].due > next_free) ? expected[i].due : next_free;
        if (i == 0 && in_progress) begin
          expected[i].optional = hardware;
          kept.push_back(expected[i]);
          if (!hardware) break;
        end else if (at <= lose) begin
          expected[i].optional = 1'b1;
          kept.push_back(expected[i]);
        end else begin
          break;
        end
        next_free = at + 1;
      end
      expected = kept;
    endfunction

    function void observe(cm_dl_seen seen);
      cm_dl_vector want;
      longint unsigned presented = seen.presented[0];
      longint unsigned complete = 0;
      longint unsigned at;
      bit data_ok = 1'b1;
      for (int p = 0; p < n_port_used; p++) if (seen.taken[p] > complete) complete = seen.taken[p];

      // the active ports present one vector together
      for (int p = 1; p < n_port_used; p++) begin
        if (seen.presented[p] != presented || seen.tag[p] != seen.tag[0] || seen.last[p] != seen.last[0]) begin
          mismatches++;
          note($sformatf("DL ports disagree: port 0 tag %h last %0b presented %0d, port %0d tag %h last %0b presented %0d",
                         seen.tag[0], seen.last[0], presented, p, seen.tag[p], seen.last[p], seen.presented[p]));
        end
      end

      while (expected.size() > 0 && expected[0].optional && (expected[0].tag != seen.tag[0] ||
                                                             expected[0].last != seen.last[0]))
      void'(expected.pop_front());
      if (expected.size() == 0 || expected[0].tag != seen.tag[0] || expected[0].last != seen.last[0]) begin
        int found = -1;
        for (int k = 1; k < expected.size() && k < 256 && found < 0; k++)
        if (expected[k].tag == seen.tag[0] && expected[k].last == seen.last[0]) found = k;
        mismatches++;
        if (found < 0) begin
          unexpected++;
          note($sformatf("unexpected DL vector at cycle %0d: slot %0d symbol %0d subband %0d subcarrier %0d%s",
                         presented, seen.tag[0].slot, seen.tag[0].symbol, seen.tag[0].subband,
                         seen.tag[0].subcarrier, (expected.size() > 0) ? {", next expected ", expected[0].describe()}
                         : ""));
          last_complete = complete;
          any_complete  = 1'b1;
          return;
        end
        note($sformatf("%0d expected DL vectors missing, from %s to %s (seen at cycle %0d)", found,
                       expected[0].describe(), expected[found-1].describe(), presented));
        missing += found;
        for (int k = 0; k < found; k++) void'(expected.pop_front());
      end

      want = expected.pop_front();
      compared++;
      if (want.nonzero) compared_nonzero++;
      at = want.due;
      if (any_complete && last_complete + 1 > at) at = last_complete + 1;
      for (int p = 0; p < n_port_used && data_ok; p++) begin
        logic [BEAT_W-1:0] want_data = want.port_data(p);
        if (want_data != seen.data[p]) begin
          data_ok = 1'b0;
          mismatches++;
          for (int i = 0; i < PORT_ANT; i++) begin
            if (want_data[CPX_W*i+:CPX_W] != seen.data[p][CPX_W*i+:CPX_W]) begin
              note($sformatf("DL data %s antenna %0d (taken %0d, %0d layers): expected I %0d Q %0d, seen I %0d Q %0d",
                             want.describe(), PORT_ANT * p + i, want.taken, want.n_beam,
                             $signed(want_data[CPX_W*i+:IQ_W]), $signed(want_data[CPX_W*i+IQ_W+:IQ_W]),
                             $signed(seen.data[p][CPX_W*i+:IQ_W]), $signed(seen.data[p][CPX_W*i+IQ_W+:IQ_W])));
              break;
            end
          end
        end
      end
      if (data_ok && presented != at) begin
        mismatches++;
        note($sformatf("DL timing %s: taken %0d, expected presentation at cycle %0d (latency %0d), seen %0d (latency %0d)",
                       want.describe(), want.taken, at, at - want.taken, presented, presented - want.taken));
      end
      if (presented == want.due) on_time++;
      if (keep_record) begin
        record_arrival.push_back(want.arrival);
        record_taken.push_back(want.taken);
        record_due.push_back(want.due);
        record_presented.push_back(presented);
        record_complete.push_back(complete);
      end
      if (keep_seen && data_ok) begin
        seen_data.push_back({seen.data[3], seen.data[2], seen.data[1], seen.data[0]});
        seen_layer.push_back(want.layer[0]);
      end
      last_complete = complete;
      any_complete  = 1'b1;
    endfunction

    // Egress drops of the vectors that reach DL egress in this cycle: a late
    // one always, and an on-time one that finds egress_capacity earlier
    // vectors still held
    function void egress_arrivals(longint unsigned cycle);
      for (int i = 0; i < expected.size(); i++) begin
        cm_dl_vector vector = expected[i];
        if (vector.arrival == 0 && vector.optional) continue;
        if (vector.arrival == 0 || vector.arrival > cycle) break;
        if (vector.arrival < cycle) continue;
        if (vector.late) begin
          expected.delete(i);
          late_drops++;
          i--;
        end else if (egress_capacity != 0 && i >= egress_capacity) begin
          expected.delete(i);
          egress_drops++;
          i--;
        end
      end
    endfunction

    function bit final_check(string test_name, bit zero_allowed);
      while (expected.size() > 0 && expected[expected.size()-1].optional) void'(expected.pop_back());
      if (expected.size() != 0) begin
        mismatches++;
        note($sformatf("%0d expected DL vectors never seen, first %s due at cycle %0d", expected.size(),
                       expected[0].describe(), expected[0].due));
      end
      $display("%s: %0d DL vectors compared (%0d non-zero), %0d mismatches, %0d unexpected, %0d missing", test_name,
               compared, compared_nonzero, mismatches, unexpected, missing);
      $display("%s: %0d DL vectors presented in their due cycle, %0d predicted egress drops, %0d of them late",
               test_name, on_time, egress_drops + late_drops, late_drops);
      if (compared < min_compared) begin
        $error("%s: only %0d DL vectors compared, at least %0d wanted", test_name, compared, min_compared);
        return 1'b0;
      end
      if (!zero_allowed && compared_nonzero * 100 < compared * min_nonzero_percent) begin
        $error("%s: only %0d of %0d compared DL vectors are non-zero, at least %0d%% wanted", test_name,
               compared_nonzero, compared, min_nonzero_percent);
        return 1'b0;
      end
      return mismatches == 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DL OUTPUT MONITOR
  // ---------------------------------------------------------------------------
  // Drives each port's tready by its own pattern, checks the hold rule on
  // every port and hands a vector to the scoreboard once every active port
  // has transferred its beat
  class cm_dl_out_monitor;
    virtual cm_dl_out_if vif;
    virtual cm_sys_if sys;
    cm_tb_rng rng;
    cm_dl_scoreboard scoreboard;
    int n_port_used = DL_PORTS;
    cm_ready_mode_e mode[DL_PORTS];
    int ready_percent = 70;
    int stall_length = 40;
    int stall_gap = 600;
    longint unsigned stall_from[DL_PORTS];  // one directed stall per port, cycles [from, until)
    longint unsigned stall_until[DL_PORTS];
    int hold_errors;
    int idle_errors;
    longint unsigned beats[DL_PORTS];
    longint unsigned stall_cycles[DL_PORTS];
    int presented_vectors;  // vectors presented on port 0 so far, for resets

    // per port
    bit holding[DL_PORTS];
    longint unsigned presented[DL_PORTS];
    logic [BEAT_W-1:0] held_data[DL_PORTS];
    cm_tag_t held_tag[DL_PORTS];
    logic held_last[DL_PORTS];
    cm_dl_seen done[DL_PORTS][$];
    int stall_left[DL_PORTS];

    function new(virtual cm_dl_out_if vif, virtual cm_sys_if sys, cm_tb_rng rng, cm_dl_scoreboard scoreboard);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
      this.scoreboard = scoreboard;
      foreach (mode[p]) begin
        mode[p] = READY_ALWAYS;
        stall_from[p] = 0;
        stall_until[p] = 0;
        holding[p] = 1'b0;
        stall_left[p] = 0;
      end
    endfunction

    // A hardware reset ends what is presented. A soft reset keeps it.
    function void hardware_reset();
      for (int p = 0; p < DL_PORTS; p++) begin
        holding[p] = 1'b0;
        done[p].delete();
      end
    endfunction

    // A vector is on the ports and not yet taken by every active port
    function bit in_progress();
      for (int p = 0; p < n_port_used; p++) if (holding[p] || done[p].size() > 0) return 1'b1;
      return 1'b0;
    endfunction

    function void sample_port(int p);
      if (p >= n_port_used) begin
        if (vif.tvalid[p] === 1'b1) begin
          idle_errors++;
          if (idle_errors <= 5) $error("DL port %0d presents a beat in a run that does not use it, cycle %0d", p, sys.cycle);
        end
        return;
      end
      if (vif.tvalid[p] === 1'b1) begin
        if (!holding[p]) begin
          presented[p] = sys.cycle;
          if (p == 0) presented_vectors++;
        end else if (vif.tdata[p] !== held_data[p] || vif.tuser[p] !== held_tag[p] || vif.tlast[p] !== held_last[p]) begin
          hold_errors++;
          $error("DL port %0d beat changed while waiting for tready at cycle %0d", p, sys.cycle);
        end
        if (vif.tready[p]) begin
          cm_dl_seen seen = new();
          beats[p]++;
          seen.data[p] = vif.tdata[p];
          seen.tag[p] = vif.tuser[p];
          seen.last[p] = vif.tlast[p];
          seen.presented[p] = presented[p];
          seen.taken[p] = sys.cycle;
          done[p].push_back(seen);
          holding[p] = 1'b0;
        end else begin
          stall_cycles[p]++;
          holding[p]   = 1'b1;
          held_data[p] = vif.tdata[p];
          held_tag[p]  = vif.tuser[p];
          held_last[p] = vif.tlast[p];
        end
      end else if (holding[p]) begin
        // a hardware reset may take a presented beat away
        if (sys.rst_n === 1'b1) begin
          hold_errors++;
          $error("DL port %0d tvalid fell without a transfer at cycle %0d", p, sys.cycle);
        end
        holding[p] = 1'b0;
      end
    endfunction

    function bit ready_next(int p);
      if (sys.cycle + 1 >= stall_from[p] && sys.cycle + 1 < stall_until[p]) return 1'b0;
      case (mode[p])
        READY_ALWAYS: return 1'b1;
        READY_RANDOM: return rng.chance(ready_percent);
        default: begin
          if (stall_left[p] > 0) stall_left[p]--;
          else if (rng.below(stall_gap) == 0) stall_left[p] = rng.range(1, stall_length);
          return stall_left[p] == 0;
        end
      endcase
    endfunction

    task run();
      vif.tready <= '1;
      forever begin
        bit complete;
        @(posedge vif.clk);
        for (int p = 0; p < DL_PORTS; p++) sample_port(p);

        // a vector is complete once every active port has transferred
        complete = 1'b1;
        for (int p = 0; p < n_port_used; p++) if (done[p].size() == 0) complete = 1'b0;
        if (complete) begin
          cm_dl_seen seen = new();
          for (int p = 0; p < n_port_used; p++) begin
            cm_dl_seen part = done[p].pop_front();
            seen.data[p] = part.data[p];
            seen.tag[p] = part.tag[p];
            seen.last[p] = part.last[p];
            seen.presented[p] = part.presented[p];
            seen.taken[p] = part.taken[p];
          end
          scoreboard.observe(seen);
        end

        scoreboard.egress_arrivals(sys.cycle);
        for (int p = 0; p < DL_PORTS; p++) vif.tready[p] <= ready_next(p);
      end
    endtask
  endclass

endpackage
