// Unit test of the UL egress: due cycles, the stall rule, overflow drops and resets.
module tb_egress;
  timeunit 1ns; timeprecision 1ps;

  import cm_pkg::*;

  parameter int unsigned N_BEAM = 16;

  localparam int unsigned BEAM_W = N_BEAM * CPX_W;
  localparam int unsigned L_UL = 112;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned HOLD_MAX = DEPTH + 2;  // buffer, fetched head and presented beat
  localparam int unsigned EARLIEST = 4;  // beam beat to presentation
  localparam int unsigned BURST = 16;
  localparam int unsigned BUCKET_CAP = 4 * BURST + 3;
  localparam int unsigned MAC_LATENCY_MIN = 19;  // ingress 6 plus MAC 9 plus take
  localparam int unsigned STALL_ABSORBED = 4 * (HOLD_MAX - BURST - 1) - L_UL;

  // Phases, in cycles
  localparam longint PHASE_BACKPRESSURE = 3000;
  localparam longint PHASE_LONG_STALL = 6000;
  // The stall starts when the due beats of a full burst at the phase start begin to pile up
  localparam longint LONG_STALL_START = PHASE_LONG_STALL + L_UL + 1;
  localparam longint PHASE_OVERFLOW = 8000;
  localparam longint OVERFLOW_STALL_START = 8200;
  localparam longint OVERFLOW_STALL_END = 10400;
  localparam longint OVERFLOW_TRAFFIC_END = 9600;
  localparam longint OVERFLOW_TAKES_START = 9000;  // single takes while full
  localparam longint PHASE_LATE = 11000;
  localparam longint SOFT_RESET_START = 12000;
  localparam longint SOFT_RESET_END = 12020;
  localparam longint HARD_RESET_START = 13000;
  localparam longint HARD_RESET_END = 13005;
  localparam longint SOFT_RESET2_START = 14500;  // lands on a due cycle with the port free
  localparam longint SOFT_RESET2_END = 14510;
  localparam longint PHASE_END = 15000;
  // The held beats age for the whole stall, by default past half the stamp range, where a wrapped
  // comparison would read them as not yet due
  localparam longint DEEP_STALL_START = 15500;
  // Two beats whose port 0 beats are more than 2^16 cycles old, as after a long disable
  localparam longint STALE_T0 = PHASE_END + 100;
  localparam longint STALE_AGE = 65537;  // 1 modulo 2^16

  class beam_beat;
    int unsigned               id;
    longint                    t0;  // cycle of the vector's port 0 beat
    longint                    deliver;  // cycle of mac_egr_beam_valid
    logic        [ BEAM_W-1:0] data;
    cm_tag_t                   tag;
    bit                        last;
    logic        [STAMP_W-1:0] arrival;
    bit                        arrival_known;
    longint                    first_seen;

    function new(int unsigned id);
      this.id       = id;
      arrival_known = 1'b0;
      first_seen    = -1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 ctl_all_enable;
  logic                                 ctl_all_soft_reset;
  logic                                 mac_egr_beam_valid;
  cm_vec_desc_t                         mac_egr_beam_desc;
  logic         [N_BEAM-1:0][CPX_W-1:0] mac_egr_beam_data;
  logic                                 m_beam_tvalid;
  logic                                 m_beam_tready;
  logic         [BEAM_W-1:0]            m_beam_tdata;
  logic         [ TAG_W-1:0]            m_beam_tuser;
  logic                                 m_beam_tlast;
  cm_alarm_t                            egr_ctl_alarm;
  logic                                 egr_ctl_quiet;

  cm_egress #(
      .N_BEAM(N_BEAM),
      .L_UL  (L_UL),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_enable    (ctl_all_enable),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .mac_egr_beam_valid(mac_egr_beam_valid),
      .mac_egr_beam_desc (mac_egr_beam_desc),
      .mac_egr_beam_data (mac_egr_beam_data),
      .m_beam_tvalid     (m_beam_tvalid),
      .m_beam_tready     (m_beam_tready),
      .m_beam_tdata      (m_beam_tdata),
      .m_beam_tuser      (m_beam_tuser),
      .m_beam_tlast      (m_beam_tlast),
      .egr_ctl_alarm     (egr_ctl_alarm),
      .egr_ctl_quiet     (egr_ctl_quiet)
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
  beam_beat plan[$];  // in delivery order
  beam_beat pending_arrival[$];  // waiting for their port 0 cycle
  beam_beat held[$];  // accepted and not yet taken
  int errors = 0;
  int unsigned next_id = 0;
  int drops_model = 0;
  int drops_seen = 0;
  int unsigned taken = 0;
  int unsigned exact_due = 0;
  int unsigned late_presented = 0;
  int unsigned max_held = 0;
  int unsigned max_held_absorbed = 0;  // inside the stall that must not drop
  longint previous_take = -10;
  bit soft_reset_previous = 1'b0;
  bit long_stall = 1'b0;  // run on into the deep stall
  longint traffic_end = PHASE_END;
  longint test_end = PHASE_END + 400;
  longint drop_pulses[$];  // cycles of the predicted egress_drop pulses
  bit took = 1'b0;  // a beat was taken in this cycle
  int deep_drops_model = 0;
  int deep_drops_seen = 0;
  int unsigned deep_backlog = 0;  // beats held as the deep stall ends
  int unsigned deep_run = 0;  // takes in consecutive cycles from the end of the deep stall
  bit deep_run_open = 1'b0;
  longint deep_head_age = 0;  // cycles since the due cycle of the oldest held beat
  longint deep_stall_cycles = 40000;
  longint deep_stall_end;
  longint deep_ready_end;
  bit late_limit = 1'b0;  // late beats from 108 to 113 cycles old
  bit stale = 1'b0;
  int unsigned limit_on_time = 0;  // arrived exactly EARLIEST cycles before the due cycle
  int unsigned limit_late = 0;  // one cycle later

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Contract-rate port 0 cycles, with bursts, and MAC delays inside the budget
  task automatic plan_traffic(longint start, longint stop, bit full_rate, int late_every,
                              longint deliver_limit);
    longint bucket_time;
    int     bucket_level;
    longint t0;
    longint last_deliver;

    bucket_time  = start;
    bucket_level = BUCKET_CAP;
    t0           = start;
    last_deliver = (plan.size() != 0) ? plan[$].deliver : start;
    while (1) begin
      beam_beat beat;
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

      beat = new(next_id++);
      beat.t0 = t0;
      beat.deliver = t0 + MAC_LATENCY_MIN + $urandom_range(0, L_UL - EARLIEST - MAC_LATENCY_MIN);
      if (late_every > 0 && beat.id % late_every == 0)
        beat.deliver = late_limit ? t0 + L_UL - EARLIEST + (beat.id / late_every) % 6 :
            t0 + L_UL + $urandom_range(0, 8);
      if (beat.deliver <= last_deliver) beat.deliver = last_deliver + 1;
      if (beat.deliver >= deliver_limit) continue;
      last_deliver = beat.deliver;
      for (int word = 0; word < BEAM_W / 32; word++) beat.data[word*32+:32] = $urandom();
      beat.tag  = TAG_W'(beat.id);
      beat.last = $urandom_range(0, 1);
      plan.push_back(beat);
      pending_arrival.push_back(beat);
    end
  endtask

  // A single beat, used for the first cycle after a reset
  task automatic add_beat(longint t0, longint deliver);
    beam_beat beat;
    beat = new(next_id++);
    beat.t0 = t0;
    beat.deliver = deliver;
    for (int word = 0; word < BEAM_W / 32; word++) beat.data[word*32+:32] = $urandom();
    beat.tag  = TAG_W'(beat.id);
    beat.last = 1'b1;
    plan.push_back(beat);
    pending_arrival.push_back(beat);
  endtask

  // Due cycle from the age modulo 2^16, or 4 cycles after arrival for a late beat
  function automatic longint due_of(beam_beat beat);
    longint age;
    age = (beat.deliver - beat.t0) % 65536;
    if (age <= L_UL - EARLIEST) return beat.deliver + L_UL - age;
    return beat.deliver + EARLIEST;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE TASKS
  // ---------------------------------------------------------------------------
  task automatic record_arrivals();
    while (pending_arrival.size() != 0 && pending_arrival[0].t0 <= cycle) begin
      beam_beat beat;
      beat = pending_arrival.pop_front();
      beat.arrival = stamp_count;
      beat.arrival_known = rst_n;
    end
  endtask

  // The buffer decides in the cycle after a beat arrives, so a take in the
  // arrival cycle makes room and a take in the next cycle does not
  beam_beat arriving;

  task automatic decide_arrival();
    if (arriving == null) return;
    if (rst_n && !ctl_all_soft_reset) begin
      if (arriving.deliver - arriving.t0 == L_UL - EARLIEST) limit_on_time++;
      if (arriving.deliver - arriving.t0 == L_UL - EARLIEST + 1) limit_late++;
      if (held.size() >= HOLD_MAX) begin
        drops_model++;
        drop_pulses.push_back(cycle + 1);
        if (in_deep_stall(cycle + 1)) deep_drops_model++;
        if (cycle < PHASE_OVERFLOW) fail("beat dropped inside the absorbed stall");
      end else held.push_back(arriving);
      if (held.size() > max_held) max_held = held.size();
      if (cycle < PHASE_OVERFLOW && held.size() > max_held_absorbed)
        max_held_absorbed = held.size();
    end
    arriving = null;
  endtask

  task automatic drive_mac();
    decide_arrival();
    mac_egr_beam_valid = 1'b0;
    mac_egr_beam_desc  = '0;
    mac_egr_beam_data  = '0;
    if (plan.size() == 0 || plan[0].deliver != cycle) return;

    begin
      beam_beat beat;
      beat                       = plan.pop_front();
      mac_egr_beam_valid         = 1'b1;
      mac_egr_beam_desc.tag      = beat.tag;
      mac_egr_beam_desc.last     = beat.last;
      mac_egr_beam_desc.arrival  = beat.arrival;
      mac_egr_beam_desc.abs_slot = 16'($urandom());
      mac_egr_beam_data          = beat.data;
      if (!rst_n || ctl_all_soft_reset || !beat.arrival_known) return;
      arriving = beat;
    end
  endtask

  function automatic bit in_deep_stall(longint at);
    return long_stall && at >= DEEP_STALL_START && at <= deep_stall_end;
  endfunction

  function automatic bit stalled();
    if (long_stall && cycle >= DEEP_STALL_START && cycle < deep_stall_end) return 1'b1;
    if (cycle >= LONG_STALL_START && cycle < LONG_STALL_START + STALL_ABSORBED) return 1'b1;
    if (cycle >= OVERFLOW_TAKES_START && cycle < OVERFLOW_TRAFFIC_END && cycle % 8 == 0)
      return 1'b0;
    if (cycle >= OVERFLOW_STALL_START && cycle < OVERFLOW_STALL_END) return 1'b1;
    if (cycle >= SOFT_RESET_START - 150 && cycle < SOFT_RESET_START + 10) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_ready();
    bit random_phase;
    random_phase = (cycle >= PHASE_BACKPRESSURE && cycle < PHASE_LONG_STALL) ||
        cycle >= HARD_RESET_END + 100;
    if (stalled()) m_beam_tready = 1'b0;
    else if (long_stall && cycle >= deep_stall_end && cycle < deep_ready_end) m_beam_tready = 1'b1;
    else if (cycle >= SOFT_RESET2_START - 5 && cycle <= SOFT_RESET2_END + 30) m_beam_tready = 1'b1;
    else if (random_phase) m_beam_tready = $urandom_range(0, 99) < 70;
    else m_beam_tready = 1'b1;
  endtask

  // Every pulse in exactly the cycle the model predicts
  task automatic check_drops();
    if (!rst_n) return;
    if (egr_ctl_alarm.egress_drop) begin
      drops_seen++;
      if (in_deep_stall(cycle)) deep_drops_seen++;
      if (drop_pulses.size() != 0 && drop_pulses[0] == cycle) void'(drop_pulses.pop_front());
      else fail("egress_drop pulse that the model does not predict");
    end
    while (drop_pulses.size() != 0 && drop_pulses[0] <= cycle) begin
      fail($sformatf("egress_drop pulse of cycle %0d missing", drop_pulses[0]));
      void'(drop_pulses.pop_front());
    end
  endtask

  task automatic monitor();
    took = 1'b0;
    if (!rst_n) return;
    if (egr_ctl_alarm != cm_alarm_t'{egress_drop: egr_ctl_alarm.egress_drop, default: 1'b0})
      fail("alarm bit outside egress_drop");

    // A held beat that is due must be on the port
    if (held.size() != 0 && held[0].first_seen < 0) begin
      longint due;
      due = due_of(held[0]);
      if (previous_take + 1 > due) due = previous_take + 1;
      if (m_beam_tvalid && cycle != due)
        fail($sformatf("beat %0d presented in cycle %0d, due %0d", held[0].id, cycle, due));
      if (!m_beam_tvalid && cycle >= due)
        fail($sformatf("beat %0d missed cycle %0d", held[0].id, due));
      if (m_beam_tvalid) begin
        held[0].first_seen = cycle;
        if (cycle == held[0].t0 + L_UL) exact_due++;
        else late_presented++;
      end
    end

    if (!m_beam_tvalid) return;
    if (held.size() == 0) begin
      fail("beat presented with none held");
      return;
    end
    if (m_beam_tdata !== held[0].data || m_beam_tuser !== TAG_W'(held[0].tag) ||
        m_beam_tlast !== held[0].last)
      fail($sformatf("payload of beat %0d differs", held[0].id));
    if (m_beam_tready) begin
      void'(held.pop_front());
      previous_take = cycle;
      taken++;
      took = 1'b1;
    end
  endtask

  // The backlog of the deep stall leaves one beat a cycle from its end
  task automatic track_deep_stall();
    if (long_stall && cycle == deep_stall_end) begin
      deep_backlog  = held.size() + (took ? 1 : 0);
      deep_run_open = 1'b1;
    end
    if (!deep_run_open) return;
    if (took) deep_run++;
    else deep_run_open = 1'b0;
  endtask

  task automatic check_quiet();
    if (rst_n && egr_ctl_quiet !== (ctl_all_soft_reset && soft_reset_previous && !m_beam_tvalid))
      fail($sformatf("quiet is %b", egr_ctl_quiet));
    soft_reset_previous = rst_n && ctl_all_soft_reset;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    long_stall = $test$plusargs("long_stall");
    late_limit = $test$plusargs("late_limit");
    stale = $test$plusargs("stale");
    void'($value$plusargs("deep_stall=%d", deep_stall_cycles));
    deep_stall_end = DEEP_STALL_START + deep_stall_cycles;
    deep_ready_end = deep_stall_end + 400;
    if (long_stall) begin
      traffic_end = deep_stall_end + 1500;
      test_end = traffic_end + 300;
    end
    if (stale) test_end = STALE_T0 + STALE_AGE + 400;

    rst_n = 1'b0;
    ctl_all_enable = 1'b1;
    ctl_all_soft_reset = 1'b0;
    mac_egr_beam_valid = 1'b0;
    mac_egr_beam_desc = '0;
    mac_egr_beam_data = '0;
    m_beam_tready = 1'b1;

    // The MAC array is reset too, so no beat started before a reset arrives after it
    plan_traffic(100, PHASE_LONG_STALL, 1'b0, 0, PHASE_END);
    plan_traffic(PHASE_LONG_STALL, PHASE_OVERFLOW - 400, 1'b1, 0, PHASE_END);
    plan_traffic(PHASE_OVERFLOW, OVERFLOW_TRAFFIC_END, 1'b1, 0, PHASE_END);
    plan_traffic(PHASE_LATE, SOFT_RESET_START - 120, 1'b0, 7, SOFT_RESET_START);
    add_beat(SOFT_RESET_END - 19, SOFT_RESET_END + 1);
    plan_traffic(SOFT_RESET_END + 2, HARD_RESET_START - 60, 1'b0, 0, HARD_RESET_START);
    add_beat(HARD_RESET_END + 1, HARD_RESET_END + 1);
    plan_traffic(HARD_RESET_END + 2, SOFT_RESET2_START - 250, 1'b0, 0, SOFT_RESET2_START - 70);
    add_beat(SOFT_RESET2_START - L_UL, SOFT_RESET2_START - 60);
    add_beat(SOFT_RESET2_START - L_UL + 1, SOFT_RESET2_START - 59);
    plan_traffic(SOFT_RESET2_END + 2, traffic_end, 1'b0, 0, traffic_end);
    // The first is on time by its age modulo 2^16 and the second, 4 cycles younger at the port
    // 0 and 2 cycles behind at egress, is late. The third is fresh and on time, with a due cycle
    // 9 cycles ahead of the first one's.
    if (stale) begin
      add_beat(STALE_T0, STALE_T0 + STALE_AGE);
      add_beat(STALE_T0 + 4, STALE_T0 + STALE_AGE + 2);
      add_beat(STALE_T0 + STALE_AGE - 10, STALE_T0 + STALE_AGE + 3);
    end

    while (cycle < test_end) begin
      @(negedge clk);
      if (cycle == 5) rst_n = 1'b1;
      ctl_all_soft_reset = (cycle >= SOFT_RESET_START && cycle <= SOFT_RESET_END) ||
          (cycle >= SOFT_RESET2_START && cycle <= SOFT_RESET2_END);

      // Soft reset keeps only the beat on the port
      if (cycle == SOFT_RESET_START || cycle == SOFT_RESET2_START) begin
        if (!m_beam_tvalid) fail("no beat on the port at the soft reset");
        while (held.size() > (m_beam_tvalid ? 1 : 0)) void'(held.pop_back());
      end
      if (cycle == HARD_RESET_START) begin
        rst_n = 1'b0;
        held.delete();
      end
      if (cycle == HARD_RESET_END + 1) rst_n = 1'b1;
      if (long_stall && cycle == deep_stall_end && held.size() != 0)
        deep_head_age = cycle - (held[0].t0 + L_UL);

      record_arrivals();
      drive_mac();
      drive_ready();
      check_drops();
      monitor();
      track_deep_stall();

      #0.2;
      check_quiet();
    end

    if (held.size() != 0) fail($sformatf("%0d beats never taken", held.size()));
    if (drops_seen != drops_model)
      fail($sformatf("egress_drop %0d, model %0d", drops_seen, drops_model));
    if (drops_model == 0) fail("overflow never reached");
    if (exact_due == 0 || late_presented == 0) fail("due rule not exercised both ways");
    if (drop_pulses.size() != 0)
      fail($sformatf("%0d egress_drop pulses missing", drop_pulses.size()));
    if (late_limit && (limit_on_time == 0 || limit_late == 0))
      fail("late limit not exercised on both sides");
    if (long_stall) begin
      if (deep_head_age + 64 < deep_stall_cycles)
        fail("the deep stall held no beat for its whole length");
      if (deep_backlog != HOLD_MAX)
        fail($sformatf("%0d beats held at the end of the deep stall", deep_backlog));
      if (deep_run < deep_backlog)
        fail($sformatf(
             "deep stall backlog of %0d left in %0d consecutive cycles", deep_backlog, deep_run));
      if (deep_drops_model == 0 || deep_drops_seen != deep_drops_model)
        fail($sformatf("deep stall drops %0d, model %0d", deep_drops_seen, deep_drops_model));
    end

    $display(
        "egress N_BEAM=%0d: %0d beats planned, %0d taken, %0d on their due cycle, %0d after it",
        N_BEAM, next_id, taken, exact_due, late_presented);
    $display(
        "drops %0d (model %0d), most beats held %0d, stall of %0d cycles absorbed with %0d held",
        drops_seen, drops_model, max_held, STALL_ABSORBED, max_held_absorbed);
    if (late_limit) $display("at the late limit: %0d on time, %0d late", limit_on_time, limit_late);
    if (long_stall)
      $display(
          "deep stall of %0d cycles: head %0d cycles past due, %0d dropped (model %0d), backlog %0d left in %0d cycles",
          deep_stall_cycles,
          deep_head_age,
          deep_drops_seen,
          deep_drops_model,
          deep_backlog,
          deep_run
      );
    if (errors == 0) begin
      $display("TEST PASSED tb_egress checks=%0d", taken + exact_due + late_presented + 1);
    end else begin
      $display("TEST FAILED tb_egress errors=%0d", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
