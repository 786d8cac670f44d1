// Stimulus, monitors and scoreboard of the top-level testbench.
package cm_tb_pkg;
  import cm_pkg::*;
  import cm_model_pkg::*;

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // Payload and timing come from this generator rather than randomize(), so a
  // named seed gives the same stimulus in every simulator.
  class cm_tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = (seed == 0) ? 64'h9E37_79B9_7F4A_7C15 : seed;
    endfunction

    static function longint unsigned hash_name(string name);
      longint unsigned h = 64'hCBF2_9CE4_8422_2325;
      for (int i = 0; i < name.len(); i++) h = (h ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
      return h;
    endfunction

    function int unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : next() % n;
    endfunction

    function int range(int low, int high);
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // UL STIMULUS
  // ---------------------------------------------------------------------------
  typedef enum int {
    UL_ERR_NONE,
    UL_ERR_TAG_MISMATCH,
    UL_ERR_SUBCARRIER,
    UL_ERR_SUBBAND,
    UL_ERR_SYMBOL,
    UL_ERR_SLOT,
    UL_ERR_MISSING_BEAT,
    UL_ERR_SHORT_SYMBOL,
    UL_ERR_OVERRATE
  } cm_ul_error_e;

  class cm_ul_vector;
    cm_tag_t tag;
    bit last;
    logic [CPX_W-1:0] antenna[64];
    longint unsigned cycle;  // planned port 0 transfer
    int skew[4];  // port offset from port 0
    cm_tag_t port_tag[4];
    bit port_skip[4];
    cm_ul_error_e error;

    function new();
      error = UL_ERR_NONE;
      foreach (skew[p]) begin
        skew[p] = 0;
        port_skip[p] = 1'b0;
      end
    endfunction

    function logic [BEAT_W-1:0] beat_data(int port);
      logic [BEAT_W-1:0] beat;
      for (int i = 0; i < PORT_ANT; i++) beat[CPX_W*i+:CPX_W] = antenna[PORT_ANT*port+i];
      return beat;
    endfunction
  endclass

  typedef struct packed {
    logic [63:0] cycle;
    logic [BEAT_W-1:0] data;
    cm_tag_t tag;
    logic last;
  } cm_ul_beat_t;

  // Plays planned beats on each port at their cycles. The upstream is never
  // stalled, so a beat offered while tready is low is lost, as the port
  // contract states.
  class cm_ul_driver;
    virtual cm_ul_if vif;
    virtual cm_sys_if sys;
    cm_tb_rng rng;
    cm_ul_beat_t port_queue[4][$];
    longint unsigned port_planned[4];
    int n_port;
    bit junk_unused_ports;  // random beats on ports ignored in 32-antenna runs
    int n_port_used;
    cm_model_timing probe_timing;
    longint unsigned probe_at;  // one probe vector in this cycle
    bit probe_hold;  // a probe vector in every cycle until one is taken
    longint unsigned probe_taken;
    longint unsigned offer_from;  // a probe vector in every cycle from here to offer_until, taken or not
    longint unsigned offer_until;

    function new(virtual cm_ul_if vif, virtual cm_sys_if sys, cm_tb_rng rng, int n_port);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
      this.n_port = n_port;
      this.n_port_used = n_port;
      foreach (port_planned[p]) port_planned[p] = 0;
    endfunction

    function void add_vector(cm_ul_vector vector);
      for (int p = 0; p < n_port_used; p++) begin
        cm_ul_beat_t beat;
        longint unsigned when;
        if (vector.port_skip[p]) continue;
        when = longint'(vector.cycle) + vector.skew[p];
        if (when <= port_planned[p]) when = port_planned[p] + 1;
        port_planned[p] = when;
        beat.cycle = when;
        beat.data = vector.beat_data(p);
        beat.tag = vector.port_tag[p];
        beat.last = vector.last;
        port_queue[p].push_back(beat);
      end
    endfunction

    function int pending();
      int count = 0;
      for (int p = 0; p < n_port; p++) count += port_queue[p].size();
      return count;
    endfunction

    function void flush();
      for (int p = 0; p < 4; p++) begin
        port_queue[p].delete();
        port_planned[p] = 0;
      end
    endfunction

    // Subcarrier 0 of the published symbol on every used port
    function void present_probe();
      cm_tag_t tag = '0;
      int abs_slot;
      int slot;
      int symbol;
      if (probe_timing != null && probe_timing.aligned && sys.cycle + 1 >= probe_timing.frame_start) begin
        probe_timing.position(sys.cycle + 1, abs_slot, slot, symbol);
        tag.slot   = SLOT_W'(slot);
        tag.symbol = SYMBOL_W'(symbol);
      end
      for (int p = 0; p < n_port; p++) begin
        while (port_queue[p].size() > 0 && port_queue[p][0].cycle <= sys.cycle + 1) void'(port_queue[p].pop_front());
        vif.tvalid[p] <= (p < n_port_used);
        vif.tdata[p]  <= {16{rng.next()}};
        vif.tuser[p]  <= tag;
        vif.tlast[p]  <= 1'b0;
      end
    endfunction

    task run();
      vif.tvalid <= '0;
      vif.tlast  <= '0;
      vif.tdata  <= '0;
      vif.tuser  <= '0;
      forever begin
        @(posedge vif.clk);
        if (probe_hold && vif.tvalid[0] === 1'b1 && vif.tready[0] === 1'b1) begin
          probe_hold  = 1'b0;
          probe_taken = sys.cycle;
        end
        if ((probe_at != 0 && sys.cycle + 1 == probe_at) || probe_hold ||
            (sys.cycle + 1 >= offer_from && sys.cycle + 1 <= offer_until)) begin
          present_probe();
          continue;
        end
        for (int p = 0; p < n_port; p++) begin
          while (p < n_port_used && port_queue[p].size() > 0 && port_queue[p][0].cycle < sys.cycle + 1)
          void'(port_queue[p].pop_front());
          if (p < n_port_used && port_queue[p].size() > 0 && port_queue[p][0].cycle == sys.cycle + 1) begin
            vif.tvalid[p] <= 1'b1;
            vif.tdata[p]  <= port_queue[p][0].data;
            vif.tuser[p]  <= port_queue[p][0].tag;
            vif.tlast[p]  <= port_queue[p][0].last;
            void'(port_queue[p].pop_front());
          end else if (p >= n_port_used && junk_unused_ports) begin
            vif.tvalid[p] <= rng.chance(30);
            vif.tdata[p]  <= {16{rng.next()}};
            vif.tuser[p]  <= TAG_W'(rng.next());
            vif.tlast[p]  <= rng.chance(5);
          end else begin
            vif.tvalid[p] <= 1'b0;
          end
        end
      end
    endtask
  endclass

  // Passes every UL beat that transferred to the model, with its cycle.
  class cm_ul_monitor;
    virtual cm_ul_if vif;
    virtual cm_sys_if sys;
    cm_model_chain model;
    int n_port;
    bit enabled;  // model follows the port
    longint unsigned beats;
    longint unsigned beats_lost;  // offered while tready was low

    function new(virtual cm_ul_if vif, virtual cm_sys_if sys, cm_model_chain model, int n_port);
      this.vif = vif;
      this.sys = sys;
      this.model = model;
      this.n_port = n_port;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (enabled) model.step(sys.cycle);
        for (int p = 0; p < n_port; p++) begin
          if (vif.tvalid[p] === 1'b1 && vif.tready[p] === 1'b1) begin
            beats++;
            if (enabled) model.ul_beat(p, sys.cycle, vif.tdata[p], vif.tuser[p], vif.tlast[p]);
          end else if (vif.tvalid[p] === 1'b1) begin
            beats_lost++;
          end
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // BEAM MONITOR AND SCOREBOARD
  // ---------------------------------------------------------------------------
  localparam int NONZERO_FLOOR_PERCENT = 90;  // compared beats that must carry a non-zero beam

  class cm_tb_scoreboard;
    cm_beam_beat expected[$];
    int compared;
    int compared_live;  // built from a live weight set
    int compared_live_nonzero;
    bit zero_weights_allowed;  // the test also compares beats from before its first set or after a reset
    bit zero_weights_only;  // the subject of the test is the zero weights before the first set
    bit dl_subject;  // a TRX64 downlink test, held to the non-zero floor of its DL vectors instead
    int mismatches;
    int unexpected;
    int egress_drops;  // predicted from the stall pattern
    int missing;
    int on_time;  // beats presented in their due cycle
    longint unsigned latency_min;
    longint unsigned latency_max;
    longint unsigned last_transfer;
    bit any_transfer;
    string cases[$];
    int max_report = 20;
    bit keep_record;  // every compared beat with its cycles, for directed checks
    longint unsigned record_egress[$];
    longint unsigned record_due[$];
    longint unsigned record_presented[$];
    longint unsigned record_taken[$];

    function void expect_beat(cm_beam_beat beat);
      expected.push_back(beat);
    endfunction

    function void note(string text);
      if (mismatches <= max_report) begin
        $error("%s", text);
        cases.push_back(text);
      end
    endfunction

    function void cut(longint unsigned keep, longint unsigned lose);
      cm_beam_beat kept[$];
      foreach (expected[i]) begin
        if (expected[i].due <= keep) kept.push_back(expected[i]);
        else if (expected[i].due <= lose) begin
          expected[i].optional = 1'b1;
          kept.push_back(expected[i]);
        end
      end
      expected = kept;
    endfunction

    function void observe(logic [BEAT_W-1:0] data, cm_tag_t tag, logic last, longint unsigned presented,
                          longint unsigned taken);
      cm_beam_beat want;
      longint unsigned due;
      while (expected.size() > 0 && expected[0].optional && (expected[0].tag != tag || expected[0].last != last))
      void'(expected.pop_front());
      if (expected.size() == 0) begin
        unexpected++;
        mismatches++;
        note($sformatf(
             "unexpected beam beat at cycle %0d tag slot %0d symbol %0d subband %0d subcarrier %0d",
             presented,
             tag.slot,
             tag.symbol,
             tag.subband,
             tag.subcarrier
             ));
        return;
      end
      // Resynchronize on the tag, so that a lost or an extra beat costs one
      // report rather than a shifted comparison of every later beat
      if (expected[0].tag != tag || expected[0].last != last) begin
        int found = -1;
        for (int k = 1; k < expected.size() && k < 256 && found < 0; k++)
        if (expected[k].tag == tag && expected[k].last == last) found = k;
        mismatches++;
        if (found < 0) begin
          unexpected++;
          note($sformatf(
               "unexpected beam beat at cycle %0d: slot %0d symbol %0d subband %0d subcarrier %0d, next expected %s",
               presented,
               tag.slot,
               tag.symbol,
               tag.subband,
               tag.subcarrier,
               expected[0].describe()
               ));
          last_transfer = taken;
          any_transfer  = 1'b1;
          return;
        end
        note($sformatf(
             "%0d expected beam beats missing, from %s to %s (seen at cycle %0d)",
             found,
             expected[0].describe(),
             expected[found-1].describe(),
             presented
             ));
        missing += found;
        for (int k = 0; k < found; k++) void'(expected.pop_front());
      end
      want = expected.pop_front();
      compared++;
      if (want.live) begin
        compared_live++;
        if (want.data != '0) compared_live_nonzero++;
      end
      due = want.due;
      if (any_transfer && last_transfer + 1 > due) due = last_transfer + 1;
      if (want.tag != tag || want.last != last) begin
        mismatches++;
        note($sformatf(
             "beam tag: expected %s last %0b, seen slot %0d symbol %0d subband %0d subcarrier %0d last %0b",
             want.describe(),
             want.last,
             tag.slot,
             tag.symbol,
             tag.subband,
             tag.subcarrier,
             last
             ));
      end else if (want.data != data) begin
        mismatches++;
        for (int b = 0; b < BEAM_MAX; b++) begin
          if (want.data[CPX_W*b+:CPX_W] != data[CPX_W*b+:CPX_W]) begin
            note($sformatf(
                 "beam data %s beam %0d: expected I %0d Q %0d, seen I %0d Q %0d",
                 want.describe(),
                 b,
                 $signed(
                     want.data[CPX_W*b+:IQ_W]
                 ),
                 $signed(
                     want.data[CPX_W*b+IQ_W+:IQ_W]
                 ),
                 $signed(
                     data[CPX_W*b+:IQ_W]
                 ),
                 $signed(
                     data[CPX_W*b+IQ_W+:IQ_W]
                 )
                 ));
            break;
          end
        end
      end else if (presented != due) begin
        mismatches++;
        note($sformatf(
             "beam timing %s: arrival %0d, expected presentation at cycle %0d (latency %0d), seen %0d (latency %0d)",
             want.describe(),
             want.arrival,
             due,
             due - want.arrival,
             presented,
             presented - want.arrival
             ));
      end
      if (presented == want.due) begin
        longint unsigned latency = presented - want.arrival;
        if (on_time == 0 || latency < latency_min) latency_min = latency;
        if (on_time == 0 || latency > latency_max) latency_max = latency;
        on_time++;
      end
      if (keep_record) begin
        record_egress.push_back(want.egress_arrival);
        record_due.push_back(want.due);
        record_presented.push_back(presented);
        record_taken.push_back(taken);
      end
      last_transfer = taken;
      any_transfer  = 1'b1;
    endfunction

    // Beams from zero weights are zero whatever the datapath does, so a test
    // passes only when most of its compared beats come from live, non-zero
    // weights. Tests that also compare zero-weight beats count live beats only.
    function bit nonzero_check(string test_name);
      int base = zero_weights_allowed ? compared_live : compared;
      $display("%s: %0d of %0d compared beats built from live weights, %0d of them non-zero", test_name,
               compared_live, compared, compared_live_nonzero);
      // The UL beats of a downlink test are still compared bit for bit, but many come before the set is live in
      // UL, so the floor is applied to the DL vectors by the DL scoreboard
      if (dl_subject) return 1'b1;
      if (zero_weights_only) begin
        if (compared_live != 0) begin
          $error("%s: %0d beats were built from live weights in a zero-weight test", test_name, compared_live);
          return 1'b0;
        end
        return 1'b1;
      end
      if (compared_live == 0 || compared_live_nonzero * 100 < NONZERO_FLOOR_PERCENT * base) begin
        $error("%s: only %0d of %0d counted beats carry a non-zero beam from live weights, the floor is %0d%%",
               test_name, compared_live_nonzero, base, NONZERO_FLOOR_PERCENT);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // Egress holds 130 beats in all. A beat that reaches it in cycle e with
    // 130 earlier beats not taken by the end of cycle e is dropped.
    function void egress_arrivals(longint unsigned cycle);
      for (int i = 0; i < expected.size(); i++) begin
        if (expected[i].egress_arrival > cycle) break;
        if (expected[i].egress_arrival == cycle && i >= MODEL_EGRESS_HELD) begin
          expected.delete(i);
          egress_drops++;
          i--;
        end
      end
    endfunction

    function bit final_check(string test_name);
      while (expected.size() > 0 && expected[expected.size()-1].optional) void'(expected.pop_back());
      if (expected.size() != 0) begin
        mismatches++;
        note($sformatf(
             "%0d expected beam beats never seen, first %s due at cycle %0d",
             expected.size(),
             expected[0].describe(),
             expected[0].due
             ));
      end
      if (compared == 0) begin
        $error("%s: no beam beat was compared", test_name);
        return 1'b0;
      end
      if (!nonzero_check(test_name)) return 1'b0;
      $display("%s: %0d beam beats compared, %0d mismatches, %0d unexpected", test_name, compared, mismatches,
               unexpected);
      $display("%s: %0d beats presented in their due cycle, latency %0d to %0d cycles", test_name, on_time,
               latency_min, latency_max);
      return mismatches == 0;
    endfunction
  endclass

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS
  } cm_ready_mode_e;

  // Drives tready by the chosen pattern, checks the AXI4-Stream hold rule and
  // hands every beat to the scoreboard with the cycle it was first presented.
  class cm_beam_monitor;
    virtual cm_beam_if vif;
    virtual cm_sys_if sys;
    cm_tb_rng rng;
    cm_tb_scoreboard scoreboard;
    cm_ready_mode_e mode;
    int ready_percent;
    int stall_length;
    int stall_gap;
    longint unsigned stall_from;  // one directed stall, cycles [from, until)
    longint unsigned stall_until;
    longint unsigned beats;
    longint unsigned stall_cycles;  // cycles with tvalid high and tready low
    int hold_errors;

    function new(virtual cm_beam_if vif, virtual cm_sys_if sys, cm_tb_rng rng, cm_tb_scoreboard scoreboard);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
      this.scoreboard = scoreboard;
      mode = READY_ALWAYS;
      ready_percent = 70;
      stall_length = 20;
      stall_gap = 400;
    endfunction

    task run();
      bit holding = 1'b0;
      longint unsigned presented = 0;
      logic [BEAT_W-1:0] held_data;
      cm_tag_t held_tag;
      logic held_last;
      int stall_left = 0;
      vif.tready <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.tvalid === 1'b1) begin
          if (!holding) presented = sys.cycle;
          else if (vif.tdata !== held_data || vif.tuser !== held_tag || vif.tlast !== held_last) begin
            hold_errors++;
            $error("beam beat changed while waiting for tready at cycle %0d", sys.cycle);
          end
          if (vif.tready) begin
            beats++;
            scoreboard.observe(vif.tdata, vif.tuser, vif.tlast, presented, sys.cycle);
            holding = 1'b0;
          end else begin
            stall_cycles++;
            holding   = 1'b1;
            held_data = vif.tdata;
            held_tag  = vif.tuser;
            held_last = vif.tlast;
          end
        end else if (holding) begin
          hold_errors++;
          $error("beam tvalid fell without a transfer at cycle %0d", sys.cycle);
          holding = 1'b0;
        end

        scoreboard.egress_arrivals(sys.cycle);

        if (sys.cycle + 1 >= stall_from && sys.cycle + 1 < stall_until) vif.tready <= 1'b0;
        else
          case (mode)
            READY_ALWAYS: vif.tready <= 1'b1;
            READY_RANDOM: vif.tready <= rng.chance(ready_percent);
            default: begin
              if (stall_left > 0) stall_left--;
              else if (rng.below(stall_gap) == 0) stall_left = rng.range(1, stall_length);
              vif.tready <= (stall_left == 0);
            end
          endcase
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // APB4 REQUESTER
  // ---------------------------------------------------------------------------
  class cm_apb_driver;
    virtual cm_apb_if vif;
    virtual cm_sys_if sys;
    longint unsigned last_access;  // cycle of the completing access phase
    int accesses;
    int errors_seen;

    function new(virtual cm_apb_if vif, virtual cm_sys_if sys);
      this.vif = vif;
      this.sys = sys;
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    // With now set the setup phase is the cycle after the current edge, which
    // lets accesses follow each other without an idle cycle.
    task access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb, output logic [31:0] rdata,
                 output logic error, input bit now = 1'b0);
      if (!now) @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      rdata = vif.prdata;
      error = vif.pslverr;
      last_access = sys.cycle;
      accesses++;
      if (error) errors_seen++;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(logic [11:0] addr, logic [31:0] data, output logic error);
      logic [31:0] unused;
      access (1'b1, addr, data, 4'hF, unused, error);
    endtask

    task read(logic [11:0] addr, output logic [31:0] data, output logic error);
      access (1'b0, addr, 32'h0, 4'h0, data, error);
    endtask

    // Starts a write so that its access phase completes at the given cycle,
    // which holds exactly when the subordinate has no wait states.
    task write_at(longint unsigned complete, logic [11:0] addr, logic [31:0] data, output logic error);
      while (sys.cycle + 3 < complete) @(posedge vif.clk);
      write(addr, data, error);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AXI4 MEMORY RESPONDER
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
  } cm_axi_burst_t;

  class cm_axi_responder;
    virtual cm_axi_wr_if vif;
    cm_tb_rng rng;
    logic [7:0] memory[longint unsigned];
    cm_axi_burst_t bursts[$];
    logic [3:0] responses[$];
    int ready_percent;
    int error_percent;  // SLVERR responses
    int outstanding;
    int max_outstanding;  // seen
    int outstanding_limit;
    int report_len;  // awlen of every report burst
    int bursts_done;
    int beats_written;
    int protocol_errors;
    logic [63:0] headers[$];  // first beat of every burst
    logic [31:0] burst_addresses[$];
    bit stalled;  // awready, wready and bvalid held low
    longint unsigned stall_cycles;  // cycles with awvalid or wvalid high while stalled
    longint unsigned address_cycles[$];  // first cycle each burst's awvalid was seen
    bit hold_response;  // bvalid held low until the test presents the response
    bit presenting;  // bvalid high, response not yet taken
    bit reset_request;  // the memory is reset at the next edge, with every burst and response it holds
    int beat;  // W beats of the oldest burst so far
    bit address_waiting;
    longint unsigned last_beat_cycles[$];  // cycle of each burst's wlast transfer
    longint unsigned response_cycles[$];  // cycle of each response transfer
    virtual cm_sys_if sys;

    function new(virtual cm_axi_wr_if vif, cm_tb_rng rng);
      this.vif = vif;
      this.rng = rng;
      ready_percent = 80;
      error_percent = 0;
      outstanding_limit = 2;
    endfunction

    function void fail(string text);
      protocol_errors++;
      $error("AXI4 report port: %s", text);
    endfunction

    // The oldest response owed, raised now and held until taken. The memory
    // is not reset with the block, so this may fall in the block's reset.
    function void present_owed(logic [1:0] resp);
      hold_response = 1'b0;
      if (responses.size() == 0 || presenting) begin
        fail("no response owed to present");
        return;
      end
      vif.bvalid <= 1'b1;
      vif.bid <= responses[0];
      vif.bresp <= resp;
      presenting = 1'b1;
    endfunction

    function void clear();
      bursts.delete();
      responses.delete();
      outstanding = 0;
      beat = 0;
      address_waiting = 1'b0;
      presenting = 1'b0;
      hold_response = 1'b0;
      stalled = 1'b0;
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.bid <= '0;
      vif.bresp <= '0;
    endfunction

    task run();
      clear();
      forever begin
        @(posedge vif.clk);
        if (reset_request) begin
          reset_request = 1'b0;
          clear();
          continue;
        end

        // address
        if (vif.awvalid === 1'b1 && !address_waiting && sys.rst_n === 1'b1) address_cycles.push_back(sys.cycle);
        address_waiting = (vif.awvalid === 1'b1) && !vif.awready;
        if (vif.awvalid === 1'b1 && vif.awready) begin
          cm_axi_burst_t burst;
          burst.id   = vif.awid;
          burst.addr = vif.awaddr;
          burst.len  = vif.awlen;
          if (vif.awburst != 2'b01) fail($sformatf("burst type %0d, expected INCR", vif.awburst));
          if (vif.awsize != 3'd3) fail($sformatf("size %0d, expected 8 bytes", vif.awsize));
          if (int'(vif.awlen) != report_len) fail($sformatf("awlen %0d, expected %0d", vif.awlen, report_len));
          if (vif.awid != 4'h0 || vif.awcache != 4'b0011 || vif.awprot != 3'b000)
            fail($sformatf("awid %h awcache %b awprot %b, expected 0, 0011, 000", vif.awid, vif.awcache, vif.awprot));
          if (vif.awaddr[2:0] != 3'b000) fail($sformatf("unaligned address %h", vif.awaddr));
          if (({20'h0, vif.awaddr[11:0]} + (32'(vif.awlen) + 1) * 8) > 32'h1000)
            fail($sformatf("burst at %h of %0d beats crosses 4 KB", vif.awaddr, vif.awlen + 1));
          bursts.push_back(burst);
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
          if (outstanding > outstanding_limit)
            fail($sformatf("%0d writes outstanding, limit %0d", outstanding, outstanding_limit));
        end

        // data
        if (vif.wvalid === 1'b1 && vif.wready) begin
          if (bursts.size() == 0) begin
            fail("write data before its address");
          end else begin
            longint unsigned base = longint'(bursts[0].addr) + longint'(beat) * 8;
            for (int i = 0; i < 8; i++) if (vif.wstrb[i]) memory[base+i] = vif.wdata[8*i+:8];
            if (vif.wstrb != 8'hFF) fail($sformatf("write strobes %b on a report beat", vif.wstrb));
            if (beat == 0) begin
              headers.push_back(vif.wdata);
              burst_addresses.push_back(bursts[0].addr);
            end
            beats_written++;
            if (vif.wlast != (beat == int'(bursts[0].len)))
              fail($sformatf("wlast %0b on beat %0d of %0d", vif.wlast, beat, bursts[0].len + 1));
            if (beat == int'(bursts[0].len)) begin
              last_beat_cycles.push_back(sys.cycle);
              responses.push_back(bursts[0].id);
              void'(bursts.pop_front());
              beat = 0;
            end else begin
              beat++;
            end
          end
        end

        // response
        if (vif.bvalid && vif.bready === 1'b1) begin
          response_cycles.push_back(sys.cycle);
          void'(responses.pop_front());
          outstanding--;
          bursts_done++;
          vif.bvalid <= 1'b0;
          presenting = 1'b0;
        end
        if (stalled && (vif.awvalid === 1'b1 || vif.wvalid === 1'b1)) stall_cycles++;
        if (!presenting && !stalled && !hold_response && responses.size() > 0 && rng.chance(ready_percent)) begin
          vif.bvalid <= 1'b1;
          vif.bid <= responses[0];
          vif.bresp <= rng.chance(error_percent) ? 2'b10 : 2'b00;
          presenting = 1'b1;
        end
        vif.awready <= !stalled && rng.chance(ready_percent);
        vif.wready  <= !stalled && rng.chance(ready_percent);
      end
    endtask

    function logic [31:0] read_word(longint unsigned addr);
      logic [31:0] word;
      for (int i = 0; i < 4; i++) word[8*i+:8] = memory.exists(addr + i) ? memory[addr+i] : 8'hxx;
      return word;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FRAME PULSE
  // ---------------------------------------------------------------------------
  class cm_frame_pulse_gen;
    virtual cm_sys_if sys;
    longint unsigned  pulses[$];  // cycles at which frame_pulse is sampled high

    function new(virtual cm_sys_if sys);
      this.sys = sys;
    endfunction

    function void schedule(longint unsigned cycle);
      pulses.push_back(cycle);
      pulses.sort();
    endfunction

    task run();
      sys.frame_pulse <= 1'b0;
      forever begin
        @(posedge sys.clk);
        while (pulses.size() > 0 && pulses[0] < sys.cycle + 1) void'(pulses.pop_front());
        sys.frame_pulse <= (pulses.size() > 0 && pulses[0] == sys.cycle + 1);
      end
    endtask
  endclass

endpackage
