// Unit test of the DL egress: due cycles, the four-port stall rule, overflow drops and resets.
module tb_dl_egress;
  timeunit 1ns; timeprecision 1ps;

  import cm_pkg::*;

  localparam int unsigned N_ANT = 64;
  localparam int unsigned N_PORT = N_ANT / PORT_ANT;
  localparam int unsigned L_DL_SPEC = 128;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned HOLD_MAX = DEPTH + 2;  // buffer, fetched head and presented vector
  localparam int unsigned EARLIEST = 4;  // array output to presentation
  localparam int unsigned BURST = 16;
  localparam int unsigned BUCKET_CAP = 4 * BURST + 3;
  localparam int unsigned ARRAY_LATENCY_MIN = 12;  // DL ingress 3 plus the precode pipeline
  localparam int unsigned STALL_ABSORBED = 4 * (HOLD_MAX - BURST - 1) - L_DL_SPEC;

  // Phases, in cycles
  localparam longint PHASE_RANDOM = 100;
  localparam longint PHASE_ONE_PORT = 3000;
  localparam longint ONE_PORT_STALL_START = PHASE_ONE_PORT + L_DL_SPEC + 1;
  localparam longint PHASE_TWO_PORTS = 5500;
  localparam longint TWO_PORTS_STALL_START = PHASE_TWO_PORTS + L_DL_SPEC + 1;
  localparam longint TWO_PORTS_HANDOVER = TWO_PORTS_STALL_START + STALL_ABSORBED / 2;
  localparam longint PHASE_OVERFLOW = 8000;
  localparam longint OVERFLOW_STALL_START = 8200;
  localparam longint OVERFLOW_STALL_END = 10400;
  localparam longint OVERFLOW_TRAFFIC_END = 9600;
  localparam longint OVERFLOW_TAKES_START = 9000;  // one port at a time while full
  localparam longint PHASE_LATE = 11000;
  localparam longint SOFT_RESET_START = 12000;
  localparam longint SOFT_RESET_END = 12020;
  localparam longint HARD_RESET_START = 13000;
  localparam longint HARD_RESET_END = 13005;
  localparam longint SOFT_RESET2_START = 14500;  // lands on a due cycle with every port free
  localparam longint SOFT_RESET2_END = 14510;
  localparam longint ANT64_STALL_START = 15300;  // one port holds a beat across an ANT64 change
  localparam longint ANT64_SWITCH = 15400;
  localparam longint ANT64_STALL_END = 15500;
  localparam longint PHASE_END = 16500;
  // The held vectors age for the whole stall, by default past half the stamp range, where a wrapped
  // comparison would read them as not yet due
  localparam longint DEEP_STALL_START = 17000;

  class dl_vector;
    int unsigned                           id;
    longint                                t0;  // cycle the DL beat was taken
    longint                                deliver;  // cycle of mac_egr_dl_valid
    logic        [ N_PORT-1:0][BEAT_W-1:0] data;
    cm_tag_t                               tag;
    bit                                    last;
    logic        [STAMP_W-1:0]             arrival;
    bit                                    arrival_known;
    longint                                first_seen;
    logic        [ N_PORT-1:0]             pending;  // ports yet to take their beat

    function new(int unsigned id);
      this.id       = id;
      arrival_known = 1'b0;
      first_seen    = -1;
      pending       = '0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                    clk = 1'b0;
  logic                                    rst_n;
  logic                                    ctl_all_soft_reset;
  cm_static_cfg_t                          ctl_all_static;
  logic                                    mac_egr_dl_valid;
  cm_vec_desc_t                            mac_egr_dl_desc;
  logic           [ N_ANT-1:0][ CPX_W-1:0] mac_egr_dl_data;
  logic           [N_PORT-1:0]             m_dl_tvalid;
  logic           [N_PORT-1:0]             m_dl_tready;
  logic           [N_PORT-1:0][BEAT_W-1:0] m_dl_tdata;
  logic           [N_PORT-1:0][ TAG_W-1:0] m_dl_tuser;
  logic           [N_PORT-1:0]             m_dl_tlast;
  cm_alarm_t                               egr_ctl_dl_alarm;
  logic                                    egr_ctl_dl_quiet;

  cm_dl_egress #(
      .N_ANT(N_ANT),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .ctl_all_static    (ctl_all_static),
      .mac_egr_dl_valid  (mac_egr_dl_valid),
      .mac_egr_dl_desc   (mac_egr_dl_desc),
      .mac_egr_dl_data   (mac_egr_dl_data),
      .m_dl_tvalid       (m_dl_tvalid),
      .m_dl_tready       (m_dl_tready),
      .m_dl_tdata        (m_dl_tdata),
      .m_dl_tuser        (m_dl_tuser),
      .m_dl_tlast        (m_dl_tlast),
      .egr_ctl_dl_alarm  (egr_ctl_dl_alarm),
      .egr_ctl_dl_quiet  (egr_ctl_dl_quiet)
  );

  // ---------------------------------------------------------------------------
  // CLOCK AND COUNTERS
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  logic [STAMP_W-1:0] stamp_count;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_count <= '0;
    else stamp_count <= stamp_count + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // PLAN
  // ---------------------------------------------------------------------------
  dl_vector plan[$];  // in delivery order
  dl_vector pending_arrival[$];  // waiting for their take cycle
  dl_vector held[$];  // accepted and not yet taken on every active port
  int errors = 0;
  int unsigned next_id = 0;
  int drops_model = 0;
  int drops_seen = 0;
  int unsigned vectors_done = 0;
  int unsigned port_takes = 0;
  int unsigned exact_due = 0;
  int unsigned late_presented = 0;
  int unsigned split_takes = 0;  // vectors whose ports took their beats in different cycles
  int unsigned max_held = 0;
  int unsigned max_held_absorbed = 0;
  longint previous_done = -10;
  bit soft_reset_previous = 1'b0;
  bit ant32 = 1'b0;
  int one_port = 2;  // stalls alone
  int last_port = 3;  // takes over the stall from port 0
  logic [N_PORT-1:0] active_ports;
  logic [N_PORT-1:0] switched_ports;  // active once ANT64 has changed
  int unsigned held_across_switch = 0;
  int unsigned switched_vectors = 0;
  int deep_port = 1;  // active before and after the ANT64 change
  bit long_stall = 1'b0;  // run on into the deep stall
  longint traffic_end = PHASE_END;
  longint test_end = PHASE_END + 400;
  longint drop_pulses[$];  // cycles of the predicted dl_egress_drop pulses
  int unsigned late_dropped = 0;
  int unsigned last_in_time = 0;  // arrived exactly EARLIEST cycles before the due cycle
  bit done_now = 1'b0;  // the last active port took its beat in this cycle
  int deep_drops_model = 0;
  int deep_drops_seen = 0;
  int unsigned deep_backlog = 0;  // vectors held as the deep stall ends
  int unsigned deep_run = 0;  // vectors done in consecutive cycles from the end of the deep stall
  bit deep_run_open = 1'b0;
  longint deep_head_age = 0;  // cycles since the due cycle of the oldest held vector
  longint deep_stall_cycles = 40000;
  longint deep_stall_end;
  longint deep_ready_end;
  bit late_before_soft_reset = 1'b0;  // a late vector arrives in the cycle before a soft reset
  int unsigned late_discarded = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Contract-rate take cycles, with bursts, and array delays inside the budget
  task automatic plan_traffic(longint start, longint stop, bit full_rate, int late_every,
                              longint deliver_limit, bit fastest = 1'b0);
    longint bucket_time;
    int     bucket_level;
    longint t0;
    longint last_deliver;

    bucket_time  = start;
    bucket_level = BUCKET_CAP;
    t0           = start;
    last_deliver = (plan.size() != 0) ? plan[$].deliver : start;
    while (1) begin
      dl_vector vector;
      longint   level_now;
      longint   candidate;

      if (full_rate) candidate = t0 + 1;
      else if ($urandom_range(0, 29) == 0) candidate = t0 + 60;
      else candidate = t0 + 1 + $urandom_range(0, 4);
      level_now = bucket_level + (candidate - bucket_time);
      if (level_now > BUCKET_CAP) level_now = BUCKET_CAP;
      if (level_now < 4) begin
        candidate = candidate + (4 - level_now);
        level_now = 4;
      end
      bucket_level = int'(level_now) - 4;
      bucket_time  = candidate;
      t0           = candidate;
      if (t0 >= stop) break;

      vector = new(next_id++);
      vector.t0 = t0;
      vector.deliver = t0 + ARRAY_LATENCY_MIN +
          $urandom_range(0, L_DL_SPEC - EARLIEST - ARRAY_LATENCY_MIN);
      if (fastest) vector.deliver = t0 + ARRAY_LATENCY_MIN;
      if (late_every > 0 && vector.id % late_every == 0)
        vector.deliver = t0 + L_DL_SPEC - EARLIEST + (vector.id / late_every) % 6;
      if (vector.deliver <= last_deliver) vector.deliver = last_deliver + 1;
      if (vector.deliver >= deliver_limit) continue;
      last_deliver = vector.deliver;
      for (int port = 0; port < int'(N_PORT); port++) begin
        for (int word = 0; word < BEAT_W / 32; word++) vector.data[port][word*32+:32] = $urandom();
      end
      vector.tag  = TAG_W'(vector.id);
      vector.last = $urandom_range(0, 1);
      plan.push_back(vector);
      pending_arrival.push_back(vector);
    end
  endtask

  // A single vector, used for the first cycle after a reset
  task automatic add_vector(longint t0, longint deliver);
    dl_vector vector;
    vector = new(next_id++);
    vector.t0 = t0;
    vector.deliver = deliver;
    for (int port = 0; port < int'(N_PORT); port++) begin
      for (int word = 0; word < BEAT_W / 32; word++) vector.data[port][word*32+:32] = $urandom();
    end
    vector.tag  = TAG_W'(vector.id);
    vector.last = 1'b1;
    plan.push_back(vector);
    pending_arrival.push_back(vector);
  endtask

  // ---------------------------------------------------------------------------
  // CYCLE TASKS
  // ---------------------------------------------------------------------------
  task automatic record_arrivals();
    while (pending_arrival.size() != 0 && pending_arrival[0].t0 <= cycle) begin
      dl_vector vector;
      vector = pending_arrival.pop_front();
      vector.arrival = stamp_count;
      vector.arrival_known = rst_n;
    end
  endtask

  // The buffer decides in the cycle after a vector arrives, so the last port
  // take of a vector in the arrival cycle makes room and one in the next does
  // not. A soft reset in that cycle discards the vector without a pulse.
  dl_vector arriving;

  task automatic decide_arrival();
    if (arriving == null) return;
    if (ctl_all_soft_reset && arriving.deliver + EARLIEST > arriving.t0 + L_DL_SPEC)
      late_discarded++;
    if (rst_n && !ctl_all_soft_reset) begin
      if (arriving.deliver + EARLIEST == arriving.t0 + L_DL_SPEC) last_in_time++;
      if (arriving.deliver + EARLIEST > arriving.t0 + L_DL_SPEC) begin
        late_dropped++;
        drops_model++;
        drop_pulses.push_back(cycle + 1);
        if (in_deep_stall(cycle + 1)) deep_drops_model++;
        if (cycle < PHASE_OVERFLOW) fail("vector dropped inside an absorbed stall");
      end else if (held.size() >= HOLD_MAX) begin
        drops_model++;
        drop_pulses.push_back(cycle + 1);
        if (in_deep_stall(cycle + 1)) deep_drops_model++;
        if (cycle < PHASE_OVERFLOW) fail("vector dropped inside an absorbed stall");
      end else held.push_back(arriving);
      if (held.size() > max_held) max_held = held.size();
      if (cycle < PHASE_OVERFLOW && held.size() > max_held_absorbed)
        max_held_absorbed = held.size();
    end
    arriving = null;
  endtask

  task automatic drive_mac();
    decide_arrival();
    mac_egr_dl_valid = 1'b0;
    mac_egr_dl_desc  = '0;
    mac_egr_dl_data  = '0;
    if (plan.size() == 0 || plan[0].deliver != cycle) return;

    begin
      dl_vector vector;
      vector                   = plan.pop_front();
      mac_egr_dl_valid         = 1'b1;
      mac_egr_dl_desc.tag      = vector.tag;
      mac_egr_dl_desc.last     = vector.last;
      mac_egr_dl_desc.arrival  = vector.arrival;
      mac_egr_dl_desc.abs_slot = 16'($urandom());
      mac_egr_dl_desc.sym_type = SYM_DL;
      mac_egr_dl_data          = vector.data;
      if (!rst_n || ctl_all_soft_reset || !vector.arrival_known) return;
      arriving = vector;
    end
  endtask

  function automatic bit in_deep_stall(longint at);
    return long_stall && at >= DEEP_STALL_START && at <= deep_stall_end;
  endfunction

  function automatic bit port_stalled(int port);
    if (long_stall && port == deep_port && cycle >= DEEP_STALL_START && cycle < deep_stall_end)
      return 1'b1;
    // Every port alone for 200 cycles inside the random phase
    if (cycle >= PHASE_RANDOM + 300 + 600 * port && cycle < PHASE_RANDOM + 500 + 600 * port)
      return 1'b1;
    if (port == one_port && cycle >= ONE_PORT_STALL_START && cycle < ONE_PORT_STALL_START + STALL_ABSORBED)
      return 1'b1;
    // Port 0 stalls first and port 3 takes over, so the vector stays blocked throughout
    if (port == 0 && cycle >= TWO_PORTS_STALL_START && cycle < TWO_PORTS_HANDOVER + 20) return 1'b1;
    if (port == last_port && cycle >= TWO_PORTS_HANDOVER &&
        cycle < TWO_PORTS_STALL_START + STALL_ABSORBED)
      return 1'b1;
    if (cycle >= OVERFLOW_TAKES_START && cycle < OVERFLOW_TRAFFIC_END && cycle % 8 == 2 * port)
      return 1'b0;
    if (cycle >= OVERFLOW_STALL_START && cycle < OVERFLOW_STALL_END) return 1'b1;
    if (port == one_port && cycle >= ANT64_STALL_START && cycle < ANT64_STALL_END) return 1'b1;
    // One port holds its beat through the first soft reset
    if (port == 1 && cycle >= SOFT_RESET_START - 150 && cycle < SOFT_RESET_END + 10) return 1'b1;
    if (port != 1 && cycle >= SOFT_RESET_START - 150 && cycle < SOFT_RESET_START - 40) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_ready();
    bit random_phase;
    random_phase = (cycle >= PHASE_RANDOM && cycle < PHASE_ONE_PORT) ||
        cycle >= HARD_RESET_END + 100;
    for (int port = 0; port < int'(N_PORT); port++) begin
      if (port_stalled(port)) m_dl_tready[port] = 1'b0;
      else if (long_stall && cycle >= deep_stall_end && cycle < deep_ready_end)
        m_dl_tready[port] = 1'b1;
      else if (cycle >= SOFT_RESET2_START - 5 && cycle <= SOFT_RESET2_END + 30)
        m_dl_tready[port] = 1'b1;
      else if (random_phase) m_dl_tready[port] = $urandom_range(0, 99) < 70;
      else m_dl_tready[port] = 1'b1;
    end
  endtask

  function automatic longint due_of(dl_vector vector);
    longint due;
    due = vector.t0 + L_DL_SPEC;
    if (vector.deliver + EARLIEST > due) due = vector.deliver + EARLIEST;
    if (previous_done + 1 > due) due = previous_done + 1;
    return due;
  endfunction

  // Every pulse in exactly the cycle the model predicts
  task automatic check_drops();
    if (!rst_n) return;
    if (egr_ctl_dl_alarm.dl_egress_drop) begin
      drops_seen++;
      if (in_deep_stall(cycle)) deep_drops_seen++;
      if (drop_pulses.size() != 0 && drop_pulses[0] == cycle) void'(drop_pulses.pop_front());
      else fail("dl_egress_drop pulse that the model does not predict");
    end
    while (drop_pulses.size() != 0 && drop_pulses[0] <= cycle) begin
      fail($sformatf("dl_egress_drop pulse of cycle %0d missing", drop_pulses[0]));
      void'(drop_pulses.pop_front());
    end
  endtask

  task automatic monitor();
    done_now = 1'b0;
    if (!rst_n) return;
    if (egr_ctl_dl_alarm != cm_alarm_t
'{dl_egress_drop: egr_ctl_dl_alarm.dl_egress_drop, default: 1'b0}
        )
      fail("alarm bit outside dl_egress_drop");

    // The front vector is presented on every active port in one cycle
    if (held.size() != 0 && held[0].first_seen < 0) begin
      longint due;
      due = due_of(held[0]);
      if (m_dl_tvalid != '0 && cycle != due)
        fail($sformatf("vector %0d presented in cycle %0d, due %0d", held[0].id, cycle, due));
      if (m_dl_tvalid == '0 && cycle >= due)
        fail($sformatf("vector %0d missed cycle %0d", held[0].id, due));
      if (m_dl_tvalid != '0) begin
        held[0].first_seen = cycle;
        // The ports follow ANT64 as the unit saw it two cycles before the presentation
        held[0].pending = (cycle >= ANT64_SWITCH + 2) ? switched_ports : active_ports;
        if (cycle >= ANT64_SWITCH + 2) switched_vectors++;
        if (cycle == held[0].t0 + L_DL_SPEC) exact_due++;
        else late_presented++;
      end
    end

    for (int port = 0; port < int'(N_PORT); port++) begin
      bit want;
      want = held.size() != 0 && held[0].first_seen >= 0 && held[0].pending[port];
      if (m_dl_tvalid[port] !== want) begin
        fail($sformatf("port %0d tvalid %b, expected %b", port, m_dl_tvalid[port], want));
        continue;
      end
      if (!want) continue;
      if (m_dl_tdata[port] !== held[0].data[port] || m_dl_tuser[port] !== TAG_W'(held[0].tag) ||
          m_dl_tlast[port] !== held[0].last)
        fail($sformatf("payload of vector %0d differs on port %0d", held[0].id, port));
      if (m_dl_tready[port]) begin
        held[0].pending[port] = 1'b0;
        port_takes++;
      end
    end

    if (held.size() != 0 && held[0].first_seen >= 0 && held[0].pending == '0) begin
      if (cycle != held[0].first_seen) split_takes++;
      void'(held.pop_front());
      previous_done = cycle;
      vectors_done++;
      done_now = 1'b1;
    end
  endtask

  // The backlog of the deep stall leaves one vector a cycle from its end
  task automatic track_deep_stall();
    if (long_stall && cycle == deep_stall_end) begin
      deep_backlog  = held.size() + (done_now ? 1 : 0);
      deep_run_open = 1'b1;
    end
    if (!deep_run_open) return;
    if (done_now) deep_run++;
    else deep_run_open = 1'b0;
  endtask

  task automatic check_quiet();
    if (rst_n && egr_ctl_dl_quiet !==
        (ctl_all_soft_reset && soft_reset_previous && m_dl_tvalid == '0))
      fail($sformatf("quiet is %b", egr_ctl_dl_quiet));
    soft_reset_previous = rst_n && ctl_all_soft_reset;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    ant32 = $test$plusargs("ant32");
    long_stall = $test$plusargs("long_stall");
    late_before_soft_reset = $test$plusargs("late_before_soft_reset");
    void'($value$plusargs("deep_stall=%d", deep_stall_cycles));
    deep_stall_end = DEEP_STALL_START + deep_stall_cycles;
    deep_ready_end = deep_stall_end + 400;
    if (long_stall) begin
      traffic_end = deep_stall_end + 1500;
      test_end = traffic_end + 300;
    end
    for (int port = 0; port < int'(N_PORT); port++) active_ports[port] = !ant32 || port < 2;
    for (int port = 0; port < int'(N_PORT); port++) switched_ports[port] = ant32 || port < 2;
    if (ant32) begin
      one_port  = 1;
      last_port = 1;
      deep_port = 3;
    end
    if (cm_pkg::L_DL != L_DL_SPEC) $error("package L_DL %0d, specification %0d", L_DL, L_DL_SPEC);

    rst_n = 1'b0;
    ctl_all_soft_reset = 1'b0;
    ctl_all_static = '0;
    ctl_all_static.ant64 = !ant32;
    ctl_all_static.n_prb = 9'd273;
    mac_egr_dl_valid = 1'b0;
    mac_egr_dl_desc = '0;
    mac_egr_dl_data = '0;
    m_dl_tready = '1;

    // The array is reset too, so nothing started before a reset arrives after it
    plan_traffic(PHASE_RANDOM, PHASE_ONE_PORT - 300, 1'b0, 0, PHASE_END);
    plan_traffic(PHASE_ONE_PORT, PHASE_TWO_PORTS - 300, 1'b1, 0, PHASE_END, 1'b1);
    plan_traffic(PHASE_TWO_PORTS, PHASE_OVERFLOW - 300, 1'b1, 0, PHASE_END, 1'b1);
    plan_traffic(PHASE_OVERFLOW, OVERFLOW_TRAFFIC_END, 1'b1, 0, PHASE_END);
    plan_traffic(PHASE_LATE, SOFT_RESET_START - 120, 1'b0, 7, SOFT_RESET_START);
    add_vector(SOFT_RESET_END - 19, SOFT_RESET_END + 1);
    plan_traffic(SOFT_RESET_END + 2, HARD_RESET_START - 60, 1'b0, 0, HARD_RESET_START);
    add_vector(HARD_RESET_END + 1, HARD_RESET_END + 1);
    plan_traffic(HARD_RESET_END + 2, SOFT_RESET2_START - 250, 1'b0, 0, SOFT_RESET2_START - 70);
    add_vector(SOFT_RESET2_START - L_DL_SPEC, SOFT_RESET2_START - 60);
    add_vector(SOFT_RESET2_START - L_DL_SPEC + 1, SOFT_RESET2_START - 59);
    if (late_before_soft_reset)
      add_vector(SOFT_RESET2_START - L_DL_SPEC + 2, SOFT_RESET2_START - 1);
    plan_traffic(SOFT_RESET2_END + 2, traffic_end, 1'b0, 0, traffic_end);

    while (cycle < test_end) begin
      @(negedge clk);
      if (cycle == 5) rst_n = 1'b1;
      ctl_all_soft_reset = (cycle >= SOFT_RESET_START && cycle <= SOFT_RESET_END) ||
          (cycle >= SOFT_RESET2_START && cycle <= SOFT_RESET2_END);

      // Soft reset keeps only the vector on the ports
      if (cycle == SOFT_RESET_START || cycle == SOFT_RESET2_START) begin
        bit on_ports;
        on_ports = held.size() != 0 && (held[0].first_seen >= 0 || due_of(held[0]) == cycle);
        if (cycle == SOFT_RESET_START && !on_ports)
          fail("no vector on the ports at the soft reset");
        if (cycle == SOFT_RESET_START && on_ports && held[0].pending == active_ports)
          fail("every port still waiting at the soft reset");
        while (held.size() > (on_ports ? 1 : 0)) void'(held.pop_back());
      end
      if (cycle == HARD_RESET_START) begin
        rst_n = 1'b0;
        held.delete();
      end
      if (cycle == HARD_RESET_END + 1) rst_n = 1'b1;

      // ANT64 changes while a port still holds a beat, which it must keep until it is taken
      if (cycle == ANT64_SWITCH) begin
        ctl_all_static.ant64 = ant32;
        if (m_dl_tvalid[one_port] && held.size() != 0 && held[0].pending[one_port])
          held_across_switch++;
        else fail("no beat held on the stalled port at the ANT64 change");
      end

      if (long_stall && cycle == deep_stall_end && held.size() != 0)
        deep_head_age = cycle - (held[0].t0 + L_DL_SPEC);

      record_arrivals();
      drive_mac();
      drive_ready();
      check_drops();
      monitor();
      track_deep_stall();

      #0.2;
      check_quiet();
    end

    if (held.size() != 0) fail($sformatf("%0d vectors never taken", held.size()));
    if (drops_seen != drops_model)
      fail($sformatf("dl_egress_drop %0d, model %0d", drops_seen, drops_model));
    if (drops_model == 0) fail("overflow never reached");
    if (exact_due == 0 || late_presented == 0) fail("due rule not exercised both ways");
    if (split_takes == 0) fail("ports never took one vector in different cycles");
    if (drop_pulses.size() != 0)
      fail($sformatf("%0d dl_egress_drop pulses missing", drop_pulses.size()));
    if (late_dropped == 0 || last_in_time == 0)
      fail("late rule not exercised on both sides of its limit");
    if (late_before_soft_reset && late_discarded != 1)
      fail($sformatf("%0d late vectors judged in a soft reset cycle, 1 planned", late_discarded));
    if (long_stall) begin
      if (deep_head_age + 64 < deep_stall_cycles)
        fail("the deep stall held no vector for its whole length");
      if (deep_backlog != HOLD_MAX)
        fail($sformatf("%0d vectors held at the end of the deep stall", deep_backlog));
      if (deep_run < deep_backlog)
        fail($sformatf(
             "deep stall backlog of %0d left in %0d consecutive cycles", deep_backlog, deep_run));
      if (deep_drops_model == 0 || deep_drops_seen != deep_drops_model)
        fail($sformatf("deep stall drops %0d, model %0d", deep_drops_seen, deep_drops_model));
    end
    if (held_across_switch != 1 || switched_vectors == 0)
      fail("ANT64 change not exercised with a held beat and later vectors");
    // Arrivals trail their takes by the array latency, so the bound is not quite reached
    if (max_held_absorbed + 4 < HOLD_MAX) fail("absorbed stalls never came near the buffer limit");

    $display(
        "dl egress ports=%0d: %0d vectors planned, %0d taken, %0d on their due cycle, %0d after it",
        $countones(active_ports), next_id, vectors_done, exact_due, late_presented);
    $display("port takes %0d, vectors taken across several cycles %0d", port_takes, split_takes);
    $display(
        "drops %0d (model %0d), most vectors held %0d, stall of %0d cycles absorbed with %0d held",
        drops_seen, drops_model, max_held, STALL_ABSORBED, max_held_absorbed);
    $display("late arrivals dropped %0d, arrivals just in time %0d", late_dropped, last_in_time);
    if (long_stall)
      $display(
          "deep stall of %0d cycles on port %0d: head %0d cycles past due, %0d dropped (model %0d), backlog %0d left in %0d cycles",
          deep_stall_cycles,
          deep_port,
          deep_head_age,
          deep_drops_seen,
          deep_drops_model,
          deep_backlog,
          deep_run
      );
    if (errors == 0) begin
      $display("TEST PASSED tb_dl_egress checks=%0d", port_takes + exact_due + late_presented + 1);
    end else begin
      $display("TEST FAILED tb_dl_egress errors=%0d", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
