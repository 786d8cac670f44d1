// Directed ingress cases whose outcome follows step by step from the deskew and tag check rules.
module tb_ingress_cases;
  timeunit 1ns; timeprecision 1ps;

  import cm_pkg::*;

  localparam int unsigned N_ANT = 64;
  localparam int unsigned N_PORT = N_ANT / PORT_ANT;
  localparam int unsigned N_PRB = 273;
  localparam int unsigned SETTLE = 80;  // idle cycles after the last beat of a case

  typedef struct {
    int unsigned offset;  // cycle after the case base
    int unsigned port;
    int unsigned subcarrier;
    int unsigned subband;
    int unsigned symbol;
  } beat_t;

  typedef struct {
    string       name;
    beat_t       beats[$];
    int unsigned realign_offset;  // 0 for none
    int unsigned soft_reset;      // soft reset cycles ahead of the base
    int unsigned want_out[$];     // subcarriers offered to the MAC array, in order
    int unsigned want_tag_error;
    int unsigned want_underrun;
  } case_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                        clk = 1'b0;
  logic                                        rst_n;
  logic                                        ctl_all_enable;
  logic                                        ctl_all_soft_reset;
  logic                                        ctl_ing_soft_request;
  cm_static_cfg_t                              ctl_all_static;
  logic           [    N_PORT-1:0]             s_ul_tvalid;
  logic           [    N_PORT-1:0]             s_ul_tready;
  logic           [    N_PORT-1:0][BEAT_W-1:0] s_ul_tdata;
  logic           [    N_PORT-1:0][ TAG_W-1:0] s_ul_tuser;
  logic           [    N_PORT-1:0]             s_ul_tlast;
  logic                                        tim_ing_ul_valid;
  logic                                        tim_ing_ul_sym_start;
  logic           [    SLOT_W-1:0]             tim_ing_ul_slot;
  logic           [  SYMBOL_W-1:0]             tim_ing_ul_symbol;
  logic           [ABS_SLOT_W-1:0]             tim_ing_ul_abs_slot;
  cm_sym_type_e                                tim_ing_ul_sym_type;
  cm_epoch_t                                   tim_all_ul_epoch_cur;
  cm_epoch_t                                   tim_all_ul_epoch_next;
  logic                                        tim_all_realign;
  logic                                        ing_mac_vec_valid;
  logic                                        mac_ing_vec_ready;
  cm_vec_desc_t                                ing_mac_vec_desc;
  logic           [     N_ANT-1:0][ CPX_W-1:0] ing_mac_vec_data;
  cm_alarm_t                                   ing_ctl_alarm;
  logic                                        ing_ctl_quiet;

  cm_ingress #(
      .N_ANT(N_ANT)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .ctl_ing_soft_request (ctl_ing_soft_request),
      .ctl_all_static       (ctl_all_static),
      .s_ul_tvalid          (s_ul_tvalid),
      .s_ul_tready          (s_ul_tready),
      .s_ul_tdata           (s_ul_tdata),
      .s_ul_tuser           (s_ul_tuser),
      .s_ul_tlast           (s_ul_tlast),
      .tim_ing_ul_valid     (tim_ing_ul_valid),
      .tim_ing_ul_sym_start (tim_ing_ul_sym_start),
      .tim_ing_ul_slot      (tim_ing_ul_slot),
      .tim_ing_ul_symbol    (tim_ing_ul_symbol),
      .tim_ing_ul_abs_slot  (tim_ing_ul_abs_slot),
      .tim_ing_ul_sym_type  (tim_ing_ul_sym_type),
      .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .tim_all_realign      (tim_all_realign),
      .ing_mac_vec_valid    (ing_mac_vec_valid),
      .mac_ing_vec_ready    (mac_ing_vec_ready),
      .ing_mac_vec_desc     (ing_mac_vec_desc),
      .ing_mac_vec_data     (ing_mac_vec_data),
      .ing_ctl_alarm        (ing_ctl_alarm),
      .ing_ctl_quiet        (ing_ctl_quiet)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // CASE TABLE
  // ---------------------------------------------------------------------------
  case_t cases[$];

  function automatic void add_beat(ref case_t item, input int unsigned offset, int unsigned port,
                                   int unsigned subcarrier, int unsigned subband = 0,
                                   int unsigned symbol = 0);
    beat_t beat;
    beat.offset = offset;
    beat.port = port;
    beat.subcarrier = subcarrier;
    beat.subband = subband;
    beat.symbol = symbol;
    item.beats.push_back(beat);
  endfunction

  // One vector with a skew per port, relative to the port 0 beat
  function automatic void add_vector(ref case_t item, input int unsigned offset,
                                     int unsigned subcarrier, int skew[4] = '{0, 0, 0, 0});
    for (int port = 0; port < 4; port++) begin
      add_beat(item, offset + skew[port], port, subcarrier);
    end
  endfunction

  function automatic case_t new_case(string name, int unsigned want_tag_error = 0,
                                     int unsigned want_underrun = 0,
                                     int unsigned realign_offset = 0, int unsigned soft_reset = 0);
    case_t item;
    item.name = name;
    item.want_tag_error = want_tag_error;
    item.want_underrun = want_underrun;
    item.realign_offset = realign_offset;
    item.soft_reset = soft_reset;
    return item;
  endfunction

  function automatic void build_cases();
    case_t item;

    // Port 3 leads by W and port 1 trails by W through a burst of one vector
    // a cycle. Every beat keeps the skew contract, so every vector passes.
    item = new_case("skew_spread");
    for (int unsigned index = 0; index < 20; index++) begin
      add_vector(item, 10 + index, index, '{0, 4, 0, -4});
      item.want_out.push_back(index);
    end
    for (int unsigned index = 20; index < 30; index++) begin
      add_vector(item, 30 + 4 * (index - 20), index, '{0, 4, 0, -4});
      item.want_out.push_back(index);
    end
    cases.push_back(item);

    // Port 3 carries the wrong subband on subcarrier 5, taken 2 cycles ahead.
    // The port 0 head goes stale first (age 7 against 11 for port 3), every
    // port loses a head and one differs: tag_error. Subcarrier 6 then fails
    // the order check: tag_error.
    item = new_case("one_port_subband", 2);
    for (int unsigned index = 0; index < 10; index++) begin
      if (index == 5) begin
        for (int port = 0; port < 3; port++) add_beat(item, 10 + 4 * index, port, index);
        add_beat(item, 10 + 4 * index - 2, 3, index, 1);
      end else begin
        add_vector(item, 10 + 4 * index, index);
      end
      if (index != 5 && index != 6) item.want_out.push_back(index);
    end
    cases.push_back(item);

    // Port 2 carries the wrong symbol on subcarrier 5. Its head has the
    // reference's subcarrier in another symbol, so it is not ahead and leaves
    // with the vector: tag_error. Subcarrier 6 then fails the order check.
    item = new_case("one_port_symbol", 2);
    for (int unsigned index = 0; index < 10; index++) begin
      if (index == 5) begin
        for (int port = 0; port < 4; port++) begin
          if (port != 2) add_beat(item, 10 + 4 * index, port, index);
        end
        add_beat(item, 10 + 4 * index, 2, index, 0, 1);
      end else begin
        add_vector(item, 10 + 4 * index, index);
      end
      if (index != 5 && index != 6) item.want_out.push_back(index);
    end
    cases.push_back(item);

    // Ports resume at different subcarriers after a soft reset. The heads of
    // ports 2 and 3 behind the port 0 head go at once: underrun. Subcarrier
    // 1250 forms and fails the order check after subcarrier 0: tag_error.
    item = new_case("resume_after_soft_reset", 1, 1, 0, 8);
    add_vector(item, 10, 0);
    add_beat(item, 12, 1, 1250);
    add_beat(item, 13, 2, 1249);
    add_beat(item, 13, 3, 1249);
    add_beat(item, 14, 0, 1250);
    add_beat(item, 14, 2, 1250);
    add_beat(item, 14, 3, 1250);
    add_beat(item, 18, 0, 1251);
    add_beat(item, 18, 3, 1251);
    add_beat(item, 19, 2, 1251);
    add_beat(item, 20, 2, 1252);
    add_beat(item, 21, 3, 1252);
    add_beat(item, 22, 0, 1252);
    add_beat(item, 22, 1, 1251);
    add_beat(item, 23, 1, 1252);
    for (int unsigned index = 1253; index < 1256; index++)
    add_vector(item, 26 + 4 * (index - 1253), index);
    item.want_out = '{0, 1251, 1252, 1253, 1254, 1255};
    cases.push_back(item);

    // A realignment restarts slot 0 symbol 0 from subcarrier 0. The restarted
    // vector starts a new symbol, so it passes, and the cut symbol ends short.
    item = new_case("realign_restart", 0, 1, 98);
    for (int unsigned index = 0; index < 20; index++) begin
      add_vector(item, 10 + 4 * index, index);
      item.want_out.push_back(index);
    end
    for (int unsigned index = 0; index < 8; index++) begin
      add_vector(item, 100 + 4 * index, index);
      item.want_out.push_back(index);
    end
    cases.push_back(item);

    // The marked vector loses its port 2 beat (underrun), so the mark moves to
    // subcarrier 1. That one ends the cut symbol (underrun) and fails the order
    // check (tag_error). Subcarrier 2 follows it and passes.
    item = new_case("realign_mark_moves", 1, 2, 100);
    for (int unsigned index = 0; index < 20; index++) begin
      add_vector(item, 10 + 4 * index, index);
      item.want_out.push_back(index);
    end
    for (int port = 0; port < 4; port++) if (port != 2) add_beat(item, 100, port, 0);
    for (int unsigned index = 1; index < 8; index++) begin
      add_vector(item, 100 + 4 * index, index);
      if (index >= 2) item.want_out.push_back(index);
    end
    cases.push_back(item);

    // Port 0 runs a burst alone while port 1 holds one beat far ahead. Each
    // port 0 head goes stale and leaves alone (underrun). The port 1 head is
    // ahead of every one of them, so it waits at the age limit until the burst
    // is over and then leaves alone as well (underrun).
    item = new_case("lone_port_ahead", 0, 25);
    add_beat(item, 10, 1, 100);
    for (int unsigned index = 0; index < 24; index++) add_beat(item, 10 + index, 0, index);
    cases.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS AND MONITORS
  // ---------------------------------------------------------------------------
  longint      cycle = 0;
  int unsigned seen_out       [$];
  int unsigned seen_tag_error;
  int unsigned seen_underrun;
  int unsigned seen_overrun;
  int          errors = 0;
  int unsigned checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic drive_beats(case_t item, longint base);
    s_ul_tvalid = '0;
    s_ul_tlast  = '0;
    foreach (item.beats[index]) begin
      beat_t   beat;
      cm_tag_t tag;
      beat = item.beats[index];
      if (base + beat.offset != cycle) continue;
      tag = '{
          slot: '0,
          symbol: SYMBOL_W'(beat.symbol),
          subband: SUBBAND_W'(beat.subband),
          subcarrier: SUBCARRIER_W'(beat.subcarrier)
      };
      s_ul_tvalid[beat.port] = 1'b1;
      s_ul_tuser[beat.port] = tag;
      for (int word = 0; word < BEAT_W / 32; word++)
      s_ul_tdata[beat.port][word*32+:32] = $urandom();
      if (!s_ul_tready[beat.port]) fail($sformatf("port %0d not ready", beat.port));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_mac_vec_valid && mac_ing_vec_ready)
        seen_out.push_back(ing_mac_vec_desc.tag.subcarrier);
      if (ing_ctl_alarm.tag_error) seen_tag_error++;
      if (ing_ctl_alarm.underrun) seen_underrun++;
      if (ing_ctl_alarm.overrun) seen_overrun++;
    end
  end

  task automatic run_case(case_t item);
    longint base;
    int unsigned last_offset;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen_out.delete();
    seen_tag_error = 0;
    seen_underrun  = 0;
    seen_overrun   = 0;
    repeat (2) @(negedge clk);

    if (item.soft_reset != 0) begin
      ctl_ing_soft_request = 1'b1;
      @(negedge clk);
      ctl_ing_soft_request = 1'b0;
      ctl_all_soft_reset   = 1'b1;
      repeat (item.soft_reset) @(negedge clk);
      ctl_all_soft_reset = 1'b0;
      @(negedge clk);
    end

    last_offset = 0;
    foreach (item.beats[index]) begin
      if (item.beats[index].offset > last_offset) last_offset = item.beats[index].offset;
    end
    base = cycle;
    while (cycle <= base + last_offset + SETTLE) begin
      drive_beats(item, base);
      tim_all_realign = item.realign_offset != 0 && cycle == base + item.realign_offset;
      @(negedge clk);
    end
    s_ul_tvalid = '0;
    tim_all_realign = 1'b0;

    if (seen_out != item.want_out)
      fail($sformatf("%s: offered %p, expected %p", item.name, seen_out, item.want_out));
    if (seen_tag_error != item.want_tag_error)
      fail($sformatf(
           "%s: tag_error %0d, expected %0d", item.name, seen_tag_error, item.want_tag_error));
    if (seen_underrun != item.want_underrun)
      fail($sformatf("%s: underrun %0d, expected %0d", item.name, seen_underrun, item.want_underrun
           ));
    if (seen_overrun != 0) fail($sformatf("%s: overrun %0d", item.name, seen_overrun));
    checks += item.want_out.size() + 3;
    $display("case %s: %0d vectors, tag_error %0d, underrun %0d", item.name, seen_out.size(),
             seen_tag_error, seen_underrun);
  endtask

  // ---------------------------------------------------------------------------
  // DISABLE FLUSH
  // ---------------------------------------------------------------------------
  // The control raises the soft request in the access phase of a CTRL write that clears the enable, then holds
  // the soft reset with the enable low. Vectors waiting in front of a stopped array are lost, tready is low from
  // the cycle after the access phase until the cycle after the first enabled one, and a symbol after the enable
  // passes.
  task automatic drive_vector(int unsigned subcarrier);
    cm_tag_t tag;
    tag = '{slot: '0, symbol: '0, subband: '0, subcarrier: SUBCARRIER_W'(subcarrier)};
    for (int port = 0; port < N_PORT; port++) begin
      s_ul_tvalid[port] = 1'b1;
      s_ul_tuser[port] = tag;
      for (int word = 0; word < BEAT_W / 32; word++) s_ul_tdata[port][word*32+:32] = $urandom();
      if (!s_ul_tready[port]) fail($sformatf("disable_flush: port %0d not ready", port));
    end
  endtask

  task automatic expect_tready(bit expected, string when);
    if (s_ul_tready !== {N_PORT{expected}}) fail($sformatf("disable_flush: tready %b %s", s_ul_tready, when));
  endtask

  task automatic disable_case();
    int unsigned want_out[$];
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen_out.delete();
    seen_tag_error = 0;
    seen_underrun  = 0;
    seen_overrun   = 0;
    repeat (2) @(negedge clk);

    // vectors held in the elastic buffer, the last one taken in the access phase
    mac_ing_vec_ready = 1'b0;
    for (int unsigned subcarrier = 0; subcarrier < 6; subcarrier++) begin
      drive_vector(subcarrier);
      @(negedge clk);
    end
    s_ul_tvalid = '0;
    repeat (4) @(negedge clk);
    drive_vector(6);
    ctl_ing_soft_request = 1'b1;
    @(negedge clk);
    s_ul_tvalid = '0;
    ctl_ing_soft_request = 1'b0;
    ctl_all_enable = 1'b0;
    ctl_all_soft_reset = 1'b1;
    for (int step = 0; step < 4; step++) begin
      expect_tready(1'b0, "in the flush");
      @(negedge clk);
    end
    ctl_all_soft_reset = 1'b0;
    mac_ing_vec_ready  = 1'b1;
    for (int step = 0; step < 40; step++) begin
      expect_tready(1'b0, "while disabled");
      @(negedge clk);
    end
    if (seen_out.size() != 0) fail($sformatf("disable_flush: %0d vectors offered from the flush", seen_out.size()));

    // enable, and one symbol from subcarrier 0
    ctl_all_enable = 1'b1;
    expect_tready(1'b0, "in the first enabled cycle");
    @(negedge clk);
    expect_tready(1'b1, "after the enable");
    for (int unsigned subcarrier = 0; subcarrier < 6; subcarrier++) begin
      drive_vector(subcarrier);
      want_out.push_back(subcarrier);
      @(negedge clk);
    end
    s_ul_tvalid = '0;
    repeat (SETTLE) @(negedge clk);

    if (seen_out != want_out) fail($sformatf("disable_flush: offered %p, expected %p", seen_out, want_out));
    if (seen_tag_error != 0 || seen_underrun != 0 || seen_overrun != 0) begin
      fail($sformatf("disable_flush: alarms tag_error %0d, underrun %0d, overrun %0d", seen_tag_error,
                     seen_underrun, seen_overrun));
    end
    checks += want_out.size() + 3;
    $display("case disable_flush: %0d vectors after the enable, none from before the disable", seen_out.size());
  endtask

  // ---------------------------------------------------------------------------
  // ALARM STRETCHER UNDER A FLOOD
  // ---------------------------------------------------------------------------
  // A stretcher as in the 64-antenna build, where up to 127 events of one kind
  // can wait for their pulse and any excess is not counted.
  localparam int unsigned FLOOD_EVENT_W = 4;
  localparam int unsigned FLOOD_WAIT_MAX = 127;

  logic [FLOOD_EVENT_W-1:0] flood_events = '0;
  logic                     flood_pulse;

  cm_ingress_alarm #(
      .EVENT_W(FLOOD_EVENT_W)
  ) u_flood_alarm (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(1'b0),
      .events    (flood_events),
      .pulse     (flood_pulse)
  );

  // A flood that overflows the wait, after which every pulse must follow the
  // previous one on the next cycle until the wait is empty. Five events a
  // cycle overflow it at once, two a cycle climb through every count of the
  // wait and land exactly on its limit.
  task automatic flood_case(int unsigned rate, int unsigned cycles);
    int unsigned waiting;
    int unsigned want_pulses;
    int unsigned lost;
    int unsigned seen_pulses;
    bit          pulse_expected;  // registered at the edge after the events
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    waiting = 0;
    want_pulses = 0;
    lost = 0;
    seen_pulses = 0;
    pulse_expected = 1'b0;
    for (int step = 0; step < cycles + FLOOD_WAIT_MAX + 10; step++) begin
      flood_events = (step < cycles) ? FLOOD_EVENT_W'(rate) : '0;
      waiting += flood_events;
      if (waiting > FLOOD_WAIT_MAX + 1) begin
        lost += waiting - (FLOOD_WAIT_MAX + 1);
        waiting = FLOOD_WAIT_MAX + 1;
      end
      pulse_expected = waiting != 0;
      if (waiting != 0) begin
        waiting--;
        want_pulses++;
      end
      @(negedge clk);
      if (flood_pulse !== pulse_expected)
        fail($sformatf("flood of %0d: pulse %b in step %0d, expected %b", rate, flood_pulse, step, pulse_expected));
      seen_pulses += flood_pulse;
    end
    flood_events = '0;
    if (lost == 0) fail($sformatf("flood of %0d: no event was lost, so the wait never filled", rate));
    if (seen_pulses != want_pulses || waiting != 0)
      fail($sformatf("flood of %0d: %0d pulses, expected %0d", rate, seen_pulses, want_pulses));
    checks += 1;
    $display("case flood of %0d a cycle: %0d pulses, %0d events lost", rate, seen_pulses, lost);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    ctl_all_enable = 1'b1;
    ctl_all_soft_reset = 1'b0;
    ctl_ing_soft_request = 1'b0;
    ctl_all_static = '0;
    ctl_all_static.ant64 = 1'b1;
    ctl_all_static.n_prb = 9'(N_PRB);
    ctl_all_static.scs30 = 1'b1;
    s_ul_tvalid = '0;
    s_ul_tdata = '0;
    s_ul_tuser = '0;
    s_ul_tlast = '0;
    tim_ing_ul_valid = 1'b1;
    tim_ing_ul_sym_start = 1'b0;
    tim_ing_ul_slot = '0;
    tim_ing_ul_symbol = '0;
    tim_ing_ul_abs_slot = '0;
    tim_ing_ul_sym_type = SYM_UL_DATA;
    tim_all_ul_epoch_cur = '0;
    tim_all_ul_epoch_cur.cfg.n_subband = 3'd4;
    tim_all_ul_epoch_next = '0;
    tim_all_ul_epoch_next.cfg.n_subband = 3'd4;
    tim_all_ul_epoch_next.first_slot = '1;
    tim_all_realign = 1'b0;
    mac_ing_vec_ready = 1'b1;

    build_cases();
    foreach (cases[index]) run_case(cases[index]);
    disable_case();
    flood_case(5, 60);
    flood_case(2, 200);

    if (errors == 0) begin
      $display("TEST PASSED tb_ingress_cases checks=%0d", checks);
    end else begin
      $display("TEST FAILED tb_ingress_cases errors=%0d", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
