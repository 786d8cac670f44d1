// Unit test of the DL ingress against an independent model of its checks, places and hand-off.
module tb_dl_ingress;
  timeunit 1ns; timeprecision 1ps;

  import cm_pkg::*;

  localparam int unsigned N_BEAM = 16;
  localparam int unsigned LAYER_W = N_BEAM * CPX_W;
  localparam int unsigned PLACES = 8;
  localparam int unsigned N_PRB = 24;
  localparam int unsigned LAST_SC = 12 * N_PRB - 1;
  localparam int unsigned SYMBOL_CYCLES = 1400;
  localparam longint TIMING_START = 100;
  localparam int unsigned N_SYMBOLS = 16;
  localparam int unsigned SUBBANDS_CUR = 3;
  localparam int unsigned SUBBANDS_NEXT = 2;
  localparam int unsigned EPOCH_SLOT = 1;
  localparam int unsigned CLOSE_DELAY = 16;
  localparam int unsigned OFFER_DELAY = 3;  // take to offer
  localparam int unsigned ALARM_DELAY = 3;  // take to tag_error or underrun pulse
  localparam int unsigned TIMER_ALARM_DELAY = CLOSE_DELAY + 2;  // symbol start to underrun pulse
  localparam int unsigned RESTART_AFTER = 40;

  typedef enum {
    SC_CLEAN,
    SC_RANDOM_READY,
    SC_HOLD,
    SC_ERRORS,
    SC_SHORT,
    SC_SLOW_MAC,
    SC_LONG_STALL,
    SC_REALIGN,
    SC_DISABLE,
    SC_SOFT_RESET,
    SC_HARD_RESET
  } scenario_e;

  class beat_item;
    int unsigned                id;
    longint                     earliest;  // first cycle it may be presented
    cm_tag_t                    tag;
    bit                         last;
    logic         [LAYER_W-1:0] data;
    string                      error_kind;
    // filled in at the take
    longint                     take_cycle;
    logic         [STAMP_W-1:0] stamp;
    cm_sym_type_e               sym_type;
    logic         [       15:0] abs_slot;

    function new(int unsigned id);
      this.id    = id;
      error_kind = "none";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                       clk = 1'b0;
  logic                                       rst_n;
  logic                                       ctl_all_enable;
  logic                                       ctl_all_soft_reset;
  logic                                       ctl_ing_soft_request;
  cm_static_cfg_t                             ctl_all_static;
  logic                                       s_dl_tvalid;
  logic                                       s_dl_tready;
  logic           [   LAYER_W-1:0]            s_dl_tdata;
  logic           [     TAG_W-1:0]            s_dl_tuser;
  logic                                       s_dl_tlast;
  logic                                       tim_ing_dl_valid;
  logic                                       tim_ing_dl_sym_start;
  logic           [    SLOT_W-1:0]            tim_ing_dl_slot;
  logic           [  SYMBOL_W-1:0]            tim_ing_dl_symbol;
  logic           [ABS_SLOT_W-1:0]            tim_ing_dl_abs_slot;
  cm_sym_type_e                               tim_ing_dl_sym_type;
  logic                                       tim_ing_dl_hold;
  cm_epoch_t                                  tim_all_ul_epoch_cur;
  cm_epoch_t                                  tim_all_ul_epoch_next;
  logic                                       tim_all_realign;
  logic                                       dl_mac_vec_valid;
  logic                                       mac_dl_vec_ready;
  cm_vec_desc_t                               dl_mac_vec_desc;
  logic           [    N_BEAM-1:0][CPX_W-1:0] dl_mac_vec_data;
  cm_alarm_t                                  ing_ctl_dl_alarm;
  logic                                       ing_ctl_dl_quiet;

  cm_dl_ingress #(
      .N_BEAM      (N_BEAM),
      .BUFFER_DEPTH(PLACES)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .ctl_ing_soft_request (ctl_ing_soft_request),
      .ctl_all_static       (ctl_all_static),
      .s_dl_tvalid          (s_dl_tvalid),
      .s_dl_tready          (s_dl_tready),
      .s_dl_tdata           (s_dl_tdata),
      .s_dl_tuser           (s_dl_tuser),
      .s_dl_tlast           (s_dl_tlast),
      .tim_ing_dl_valid     (tim_ing_dl_valid),
      .tim_ing_dl_sym_start (tim_ing_dl_sym_start),
      .tim_ing_dl_slot      (tim_ing_dl_slot),
      .tim_ing_dl_symbol    (tim_ing_dl_symbol),
      .tim_ing_dl_abs_slot  (tim_ing_dl_abs_slot),
      .tim_ing_dl_sym_type  (tim_ing_dl_sym_type),
      .tim_ing_dl_hold      (tim_ing_dl_hold),
      .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .tim_all_realign      (tim_all_realign),
      .dl_mac_vec_valid     (dl_mac_vec_valid),
      .mac_dl_vec_ready     (mac_dl_vec_ready),
      .dl_mac_vec_desc      (dl_mac_vec_desc),
      .dl_mac_vec_data      (dl_mac_vec_data),
      .ing_ctl_dl_alarm     (ing_ctl_dl_alarm),
      .ing_ctl_dl_quiet     (ing_ctl_dl_quiet)
  );

  // ---------------------------------------------------------------------------
  // CLOCK, CYCLE NUMBERS AND TIMING UNIT STAND-IN
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  logic [STAMP_W-1:0] stamp_count;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_count <= '0;
    else stamp_count <= stamp_count + 1'b1;
  end

  function automatic longint boundary(longint symbol_index);
    return TIMING_START + symbol_index * SYMBOL_CYCLES;
  endfunction

  function automatic longint symbol_of_cycle(longint at_cycle);
    return (at_cycle < TIMING_START) ? 0 : (at_cycle - TIMING_START) / SYMBOL_CYCLES;
  endfunction

  function automatic cm_sym_type_e symbol_type(longint symbol_in_slot);
    if (symbol_in_slot % 7 == 6) return SYM_IDLE;
    if (symbol_in_slot % 5 == 2) return SYM_UL_DATA;
    return SYM_DL;
  endfunction

  always_comb begin
    longint index;
    longint symbol_count;
    index = cycle - TIMING_START;
    symbol_count = (index >= 0) ? index / SYMBOL_CYCLES : 0;
    tim_ing_dl_valid = index >= 0;
    tim_ing_dl_sym_start = index >= 0 && (index % SYMBOL_CYCLES) == 0;
    tim_ing_dl_symbol = SYMBOL_W'(symbol_count % 14);
    tim_ing_dl_slot = SLOT_W'((symbol_count / 14) % 20);
    tim_ing_dl_abs_slot = ABS_SLOT_W'(symbol_count / 14);
    tim_ing_dl_sym_type = symbol_type(symbol_count % 14);
  end

  function automatic scenario_e scenario(longint symbol_index);
    case (symbol_index)
      2: return SC_RANDOM_READY;
      3: return SC_HOLD;
      4, 5, 15: return SC_ERRORS;
      6: return SC_SHORT;
      7: return SC_SLOW_MAC;
      8: return SC_LONG_STALL;
      9: return SC_REALIGN;
      10: return SC_DISABLE;
      11: return SC_SOFT_RESET;
      13: return SC_HARD_RESET;
      default: return SC_CLEAN;
    endcase
  endfunction

  // Windows, inclusive
  localparam longint HOLD_START = boundary(3) + 300;
  localparam longint HOLD_END = boundary(3) + 600;
  localparam longint HOLD2_START = boundary(11) - 150;  // runs across a symbol start
  localparam longint HOLD2_END = boundary(11) + 120;
  localparam longint STALL_START = boundary(8) + 100;
  localparam longint STALL_END = boundary(8) + 500;
  localparam longint DISABLE_START = boundary(10) + 200;
  localparam longint DISABLE_END = boundary(10) + 320;
  localparam longint SOFT_RESET_START = boundary(11) + 600;
  localparam longint SOFT_RESET_END = boundary(12) + 1;
  localparam longint HARD_RESET_START = boundary(13) + 700;
  localparam longint HARD_RESET_END = boundary(14) + 1;

  // ---------------------------------------------------------------------------
  // SCOREBOARD STATE
  // ---------------------------------------------------------------------------
  beat_item source_queue[$];
  beat_item presented;
  beat_item expected[$];  // passed vectors in order, offered from take + OFFER_DELAY
  longint tag_error_due[$];  // pulse cycles
  longint underrun_due[$];
  longint release_due[$];  // cycles in which a failed vector frees its place

  int errors = 0;
  int unsigned next_id = 0;
  int unsigned taken = 0;
  int unsigned handed = 0;
  int unsigned offer_checks = 0;
  int unsigned tready_checks = 0;
  int unsigned first_cycle_probes = 0;
  int unsigned request_probes = 0;
  int unsigned full_cycles = 0;  // tready low only for lack of room
  int unsigned hold_cycles = 0;
  int unsigned model_tag_errors = 0;
  int unsigned model_underruns = 0;
  int unsigned seen_tag_errors = 0;
  int unsigned seen_underruns = 0;
  int unsigned error_counts[string];

  // Check state of the model
  bit have_previous = 1'b0;
  bit symbol_open = 1'b0;
  bit realign_pending = 1'b0;
  logic [SLOT_W-1:0] previous_slot;
  logic [SYMBOL_W-1:0] previous_symbol;
  logic [SUBBAND_W-1:0] previous_subband;
  logic [SUBCARRIER_W-1:0] previous_subcarrier;
  longint last_take = -100;
  longint last_reset_cycle = -100;

  // Places and tready
  int places_used = 0;
  bit tready_model = 1'b0;
  bit soft_reset_previous = 1'b0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // TRAFFIC PLAN
  // ---------------------------------------------------------------------------
  function automatic int unsigned subband_of(int unsigned subcarrier, int unsigned n_subband);
    return (subcarrier * n_subband) / (LAST_SC + 1);
  endfunction

  function automatic int unsigned subbands_at(longint symbol_index);
    return ((symbol_index / 14) >= EPOCH_SLOT) ? SUBBANDS_NEXT : SUBBANDS_CUR;
  endfunction

  function automatic string pick_error(int unsigned subband);
    case ($urandom_range(
        0, 7
    ))
      0: return "slot";
      1: return "symbol";
      2: return "skip";
      3: return "repeat";
      4: return "tlast";
      5: return (subband > 0) ? "subband_dec" : "subband_high";
      default: return "subband_high";
    endcase
  endfunction

  task automatic plan_symbol(longint symbol_index);
    scenario_e   kind;
    longint      start;
    int unsigned n_subband;
    int unsigned truncate_at;
    int unsigned restart_at;
    bit          bursty;
    bit          add_range_error;
    string       forced          [int unsigned];
    int unsigned last_error;

    kind = scenario(symbol_index);
    start = boundary(symbol_index) + 2;
    n_subband = subbands_at(symbol_index);
    truncate_at = LAST_SC + 2;
    restart_at = (kind == SC_REALIGN) ? RESTART_AFTER : LAST_SC + 2;
    bursty = kind == SC_HOLD || kind == SC_SLOW_MAC || kind == SC_LONG_STALL ||
        (kind != SC_ERRORS && $urandom_range(0, 1));
    add_range_error = symbol_index == 5;
    last_error = 0;

    if (symbol_index == 4) begin
      forced[20]  = "slot";
      forced[40]  = "symbol";
      forced[60]  = "skip";
      forced[80]  = "repeat";
      forced[100] = "tlast";
      forced[120] = "subband_high";
      forced[200] = "subband_dec";
    end
    if (kind == SC_SHORT) truncate_at = 150;
    if (symbol_index == N_SYMBOLS - 1) truncate_at = 120;

    for (
        int unsigned index = 0;
        index <= LAST_SC + 1 + ((kind == SC_REALIGN) ? RESTART_AFTER : 0);
        index++
    ) begin
      beat_item    item;
      int unsigned subcarrier;
      int unsigned subband;

      subcarrier = (index >= restart_at) ? index - restart_at : index;
      if (subcarrier >= truncate_at) break;
      if (subcarrier == LAST_SC + 1 && !add_range_error) break;

      item = new(next_id++);
      if (index == 0) item.earliest = start;
      else if (bursty) item.earliest = 0;
      else item.earliest = -longint'($urandom_range(0, 3));  // gap after the previous take
      subband = subband_of((subcarrier > LAST_SC) ? LAST_SC : subcarrier, n_subband);
      item.tag.slot = SLOT_W'((symbol_index / 14) % 20);
      item.tag.symbol = SYMBOL_W'(symbol_index % 14);
      item.tag.subband = SUBBAND_W'(subband);
      item.tag.subcarrier = SUBCARRIER_W'(subcarrier);
      item.last = subcarrier == LAST_SC;
      for (int word = 0; word < LAYER_W / 32; word++) item.data[word*32+:32] = $urandom();

      if (kind == SC_ERRORS && subcarrier >= 2 && subcarrier + 3 <= LAST_SC) begin
        if (forced.exists(subcarrier)) item.error_kind = forced[subcarrier];
        else if ($urandom_range(0, 99) < 4 && subcarrier >= last_error + 4)
          item.error_kind = pick_error(subband);
      end
      if (subcarrier == LAST_SC + 1) item.error_kind = "range";
      if (item.error_kind == "subband_dec" && subband == 0) item.error_kind = "subband_high";
      if (index == restart_at) item.error_kind = "realign";

      case (item.error_kind)
        "slot": item.tag.slot = SLOT_W'((symbol_index / 14 + 1) % 20);
        "symbol": item.tag.symbol = SYMBOL_W'((symbol_index + 1) % 14);
        "tlast": item.last = 1'b1;
        "subband_dec": item.tag.subband = SUBBAND_W'(subband - 1);
        "subband_high": item.tag.subband = SUBBAND_W'(n_subband);
        "range": item.last = 1'b1;
        default: ;
      endcase

      if (item.error_kind != "none") begin
        last_error = subcarrier;
        if (!error_counts.exists(item.error_kind)) error_counts[item.error_kind] = 0;
        error_counts[item.error_kind]++;
      end

      if (item.error_kind == "skip") continue;
      source_queue.push_back(item);
      if (item.error_kind == "repeat") begin
        beat_item copy;
        copy = new(next_id++);
        copy.earliest = 0;
        copy.tag = item.tag;
        copy.last = item.last;
        copy.data = ~item.data;
        source_queue.push_back(copy);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // MODEL OF THE CHECKS
  // ---------------------------------------------------------------------------
  function automatic bit model_check(beat_item item, bit restart);
    bit                             new_symbol;
    logic        [SUBCARRIER_W-1:0] expected_subcarrier;
    logic        [  ABS_SLOT_W-1:0] distance;
    int unsigned                    n_subband;
    bit                             ok;

    new_symbol = !have_previous || restart || item.tag.slot != previous_slot ||
        item.tag.symbol != previous_symbol;
    if (new_symbol && symbol_open) begin
      model_underruns++;
      underrun_due.push_back(item.take_cycle + ALARM_DELAY);
    end
    expected_subcarrier = new_symbol ? '0 : previous_subcarrier + 1'b1;
    distance = item.abs_slot - ABS_SLOT_W'(EPOCH_SLOT);
    n_subband = distance[ABS_SLOT_W-1] ? SUBBANDS_CUR : SUBBANDS_NEXT;

    ok = tim_ing_dl_valid && item.tag.slot == tim_ing_dl_slot &&
        item.tag.symbol == tim_ing_dl_symbol;
    ok = ok && item.tag.subcarrier == expected_subcarrier && item.tag.subcarrier <= LAST_SC;
    ok = ok && item.last == (item.tag.subcarrier == LAST_SC);
    ok = ok && item.tag.subband < n_subband && (new_symbol || item.tag.subband >= previous_subband);

    have_previous = 1'b1;
    symbol_open = !item.last;
    previous_slot = item.tag.slot;
    previous_symbol = item.tag.symbol;
    previous_subband = item.tag.subband;
    previous_subcarrier = item.tag.subcarrier;
    return ok;
  endfunction

  // Short symbol seen 16 cycles after a symbol start, unless a vector is at the check
  task automatic model_timer();
    longint start;
    if ((cycle - TIMING_START) % SYMBOL_CYCLES != CLOSE_DELAY || cycle < TIMING_START) return;
    start = cycle - CLOSE_DELAY;
    if (last_reset_cycle >= start) return;
    if (last_take == cycle - 1) return;
    if (symbol_open &&
        (previous_slot != tim_ing_dl_slot || previous_symbol != tim_ing_dl_symbol)) begin
      model_underruns++;
      underrun_due.push_back(cycle + 2);
      symbol_open = 1'b0;
    end
  endtask

  task automatic model_take(beat_item item);
    bit restart;
    item.take_cycle = cycle;
    item.stamp = stamp_count;
    item.sym_type = tim_ing_dl_sym_type;
    item.abs_slot = tim_ing_dl_abs_slot;
    restart = realign_pending || tim_all_realign;
    realign_pending = 1'b0;
    last_take = cycle;
    taken++;
    if (ctl_all_soft_reset) return;
    if (model_check(item, restart)) begin
      expected.push_back(item);
    end else begin
      model_tag_errors++;
      tag_error_due.push_back(cycle + ALARM_DELAY);
      release_due.push_back(cycle + 2);
    end
  endtask

  // A soft reset in cycle r loses every pulse after r, a hardware reset from h on
  task automatic model_reset(longint keep_until);
    while (tag_error_due.size() != 0 && tag_error_due[$] > keep_until) begin
      void'(tag_error_due.pop_back());
      model_tag_errors--;
    end
    while (underrun_due.size() != 0 && underrun_due[$] > keep_until) begin
      void'(underrun_due.pop_back());
      model_underruns--;
    end
    expected.delete();
    release_due.delete();
    places_used = 0;
    have_previous = 1'b0;
    symbol_open = 1'b0;
    realign_pending = 1'b0;
    last_reset_cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // DRIVERS AND MONITORS
  // ---------------------------------------------------------------------------
  task automatic drive_source();
    // A beat stays presented from the first soft reset cycle until it is taken
    if (presented == null && cycle == SOFT_RESET_START) begin
      presented = new(next_id++);
      presented.tag.slot = SLOT_W'((symbol_of_cycle(cycle) / 14) % 20);
      presented.tag.symbol = SYMBOL_W'(symbol_of_cycle(cycle) % 14);
      presented.last = 1'b0;
      for (int word = 0; word < LAYER_W / 32; word++) presented.data[word*32+:32] = $urandom();
    end
    if (presented == null && source_queue.size() != 0) begin
      beat_item head;
      longint   ready_at;
      head = source_queue[0];
      ready_at = (head.earliest > 0) ? head.earliest : last_take + 1 - head.earliest;
      if (ready_at <= cycle) presented = source_queue.pop_front();
    end
    s_dl_tvalid = presented != null;
    s_dl_tdata  = (presented != null) ? presented.data : '0;
    s_dl_tuser  = (presented != null) ? TAG_W'(presented.tag) : '0;
    s_dl_tlast  = (presented != null) ? presented.last : 1'b0;
  endtask

  task automatic drive_mac();
    scenario_e kind;
    kind = scenario(symbol_of_cycle(cycle));
    case (kind)
      SC_RANDOM_READY, SC_HOLD: mac_dl_vec_ready = $urandom_range(0, 99) < 50;
      SC_SLOW_MAC:
      mac_dl_vec_ready = (cycle < boundary(7) + 400) ? cycle % 8 == 0 : $urandom_range(0, 99) < 90;
      SC_LONG_STALL: mac_dl_vec_ready = !(cycle >= STALL_START && cycle <= STALL_END);
      default: mac_dl_vec_ready = $urandom_range(0, 99) < 90;
    endcase
  endtask

  function automatic bit offer_matches(beat_item item);
    cm_vec_desc_t desc;
    desc.tag      = item.tag;
    desc.last     = item.last;
    desc.sym_type = item.sym_type;
    desc.abs_slot = item.abs_slot;
    desc.arrival  = item.stamp;
    return dl_mac_vec_desc === desc && dl_mac_vec_data === item.data;
  endfunction

  // Everything observed after the outputs of this cycle have settled
  task automatic observe();
    bit take;
    bit hand_off;
    bit offer_expected;
    int releases;

    // Port
    if (s_dl_tready !== tready_model)
      fail($sformatf("tready %b, model %b", s_dl_tready, tready_model));
    tready_checks++;
    if (cycle == SOFT_RESET_START) begin
      if (!s_dl_tvalid) fail("no beat offered in the first soft reset cycle");
      else if (s_dl_tready) fail("beat taken in the first soft reset cycle");
      else request_probes++;
    end
    if (cycle == SOFT_RESET_END + 1 || cycle == HARD_RESET_END + 1) begin
      if (!s_dl_tvalid) fail("no beat offered in the first cycle after a reset");
      else first_cycle_probes++;
    end
    take = s_dl_tvalid && s_dl_tready;

    // Offer and hand-off
    offer_expected = rst_n && !ctl_all_soft_reset && expected.size() != 0 &&
        expected[0].take_cycle + OFFER_DELAY <= cycle;
    if (dl_mac_vec_valid !== offer_expected)
      fail($sformatf("offer valid %b, model %b", dl_mac_vec_valid, offer_expected));
    hand_off = dl_mac_vec_valid && mac_dl_vec_ready && rst_n;
    if (offer_expected) begin
      offer_checks++;
      if (!offer_matches(expected[0]))
        fail($sformatf("offered vector differs from beat %0d", expected[0].id));
    end
    if (hand_off && expected.size() != 0) begin
      void'(expected.pop_front());
      handed++;
    end

    // Alarms
    if (rst_n) begin
      if (ing_ctl_dl_alarm.dl_tag_error) begin
        seen_tag_errors++;
        if (tag_error_due.size() == 0 || tag_error_due[0] != cycle)
          fail("unexpected dl_tag_error pulse");
        else void'(tag_error_due.pop_front());
      end
      if (ing_ctl_dl_alarm.dl_underrun) begin
        seen_underruns++;
        if (underrun_due.size() == 0 || underrun_due[0] != cycle)
          fail("unexpected dl_underrun pulse");
        else void'(underrun_due.pop_front());
      end
      if (tag_error_due.size() != 0 && tag_error_due[0] < cycle) begin
        fail("dl_tag_error pulse missing");
        void'(tag_error_due.pop_front());
      end
      if (underrun_due.size() != 0 && underrun_due[0] < cycle) begin
        fail("dl_underrun pulse missing");
        void'(underrun_due.pop_front());
      end
      if ((ing_ctl_dl_alarm & ~cm_alarm_t
'{dl_tag_error: 1'b1, dl_underrun: 1'b1, default: 1'b0}
          ) != '0)
        fail("alarm bit outside the DL ingress bits");
      if (ing_ctl_dl_quiet !== (ctl_all_soft_reset && soft_reset_previous))
        fail($sformatf("quiet is %b", ing_ctl_dl_quiet));
    end

    // Model step: timer first, because a beat taken now reaches the check next cycle
    if (rst_n) model_timer();
    else last_reset_cycle = cycle;
    if (take) begin
      model_take(presented);
      presented = null;
    end

    releases = 0;
    while (release_due.size() != 0 && release_due[0] == cycle) begin
      void'(release_due.pop_front());
      releases++;
    end
    if (rst_n && ctl_all_soft_reset) begin
      model_reset(cycle);
      tready_model = 1'b0;
    end else if (rst_n) begin
      places_used = places_used + (take ? 1 : 0) - releases - (hand_off ? 1 : 0);
      if (places_used < 0 || places_used > int'(PLACES)) fail("model places out of range");
      tready_model = ctl_all_enable && !ctl_ing_soft_request && !tim_ing_dl_hold &&
          places_used < int'(PLACES);
      if (ctl_all_enable && !ctl_ing_soft_request && !tim_ing_dl_hold && !tready_model)
        full_cycles++;
      if (tim_ing_dl_hold) hold_cycles++;
    end else begin
      tready_model = 1'b0;
    end
    if (tim_all_realign && !take) realign_pending = 1'b1;
    soft_reset_previous = rst_n && ctl_all_soft_reset;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  longint realign_cycle = -1;
  string case_kinds[] = '{
      "slot",
      "symbol",
      "skip",
      "repeat",
      "tlast",
      "subband_high",
      "subband_dec",
      "range",
      "realign"
  };

  initial begin
    rst_n = 1'b0;
    ctl_all_enable = 1'b0;
    ctl_all_soft_reset = 1'b0;
    ctl_ing_soft_request = 1'b0;
    ctl_all_static = '0;
    ctl_all_static.ant64 = 1'b1;
    ctl_all_static.n_prb = 9'(N_PRB);
    ctl_all_static.scs30 = 1'b1;
    tim_all_ul_epoch_cur = '0;
    tim_all_ul_epoch_cur.cfg.n_subband = 3'(SUBBANDS_CUR);
    tim_all_ul_epoch_next = '0;
    tim_all_ul_epoch_next.cfg.n_subband = 3'(SUBBANDS_NEXT);
    tim_all_ul_epoch_next.first_slot = ABS_SLOT_W'(EPOCH_SLOT);
    tim_all_realign = 1'b0;
    tim_ing_dl_hold = 1'b0;
    s_dl_tvalid = 1'b0;
    s_dl_tdata = '0;
    s_dl_tuser = '0;
    s_dl_tlast = 1'b0;
    mac_dl_vec_ready = 1'b0;
    presented = null;

    while (cycle < boundary(
        N_SYMBOLS
    ) + 200) begin
      @(negedge clk);
      if (cycle == 5) rst_n = 1'b1;
      if (cycle == 10) ctl_all_enable = 1'b1;
      ctl_all_enable = cycle >= 10 && !(cycle >= DISABLE_START && cycle <= DISABLE_END);
      ctl_ing_soft_request = cycle == SOFT_RESET_START - 1;
      ctl_all_soft_reset = cycle >= SOFT_RESET_START && cycle <= SOFT_RESET_END;
      tim_ing_dl_hold = (cycle >= HOLD_START && cycle <= HOLD_END) ||
          (cycle >= HOLD2_START && cycle <= HOLD2_END);

      // The source keeps a presented beat through a reset and drops the rest of the symbol
      if (cycle == SOFT_RESET_START || cycle == HARD_RESET_START) source_queue.delete();
      if (cycle == HARD_RESET_START) begin
        rst_n = 1'b0;
        model_reset(cycle - 1);
        tready_model = 1'b0;
      end
      if (cycle == HARD_RESET_END + 1) rst_n = 1'b1;

      for (longint symbol_index = 0; symbol_index < N_SYMBOLS; symbol_index++) begin
        if (cycle == boundary(symbol_index) - 40) plan_symbol(symbol_index);
      end

      // Realignment a few cycles before the restarted beat can be taken
      if (scenario(
              symbol_of_cycle(cycle)
          ) == SC_REALIGN && realign_cycle < 0 && presented == null && source_queue.size() != 0 &&
              source_queue[0].error_kind == "realign")
        realign_cycle = cycle;
      tim_all_realign = cycle == realign_cycle;

      drive_source();
      drive_mac();
      #0.2;
      observe();
    end

    // ---------------------------------------------------------------------------
    // RESULTS
    // ---------------------------------------------------------------------------
    if (expected.size() != 0)
      fail($sformatf("%0d passed vectors never handed off", expected.size()));
    if (source_queue.size() != 0 || presented != null) fail("source never drained");
    if (seen_tag_errors != model_tag_errors)
      fail($sformatf("dl_tag_error pulses %0d, model %0d", seen_tag_errors, model_tag_errors));
    if (seen_underruns != model_underruns)
      fail($sformatf("dl_underrun pulses %0d, model %0d", seen_underruns, model_underruns));
    foreach (error_counts[kind]) $display("injected %s: %0d", kind, error_counts[kind]);
    foreach (case_kinds[index]) begin
      if (!error_counts.exists(case_kinds[index]))
        fail($sformatf("case %s never planned", case_kinds[index]));
    end
    if (model_underruns < 3) fail("fewer than three short symbols seen");
    if (full_cycles == 0) fail("tready never fell for lack of room");
    if (hold_cycles == 0) fail("hold never exercised");
    if (first_cycle_probes != 2) fail("first cycle after a reset not probed twice");
    if (request_probes != 1) fail("first soft reset cycle not probed");
    if (realign_cycle < 0) fail("realignment never driven");

    $display(
        "dl ingress: %0d beats planned, %0d taken, %0d handed to the array, %0d offers checked",
        next_id, taken, handed, offer_checks);
    $display("alarms: dl_tag_error %0d, dl_underrun %0d (model %0d, %0d)", seen_tag_errors,
             seen_underruns, model_tag_errors, model_underruns);
    $display("tready: %0d cycles checked, %0d low for lack of room, %0d hold cycles",
             tready_checks, full_cycles, hold_cycles);
    if (errors == 0) begin
      $display("TEST PASSED tb_dl_ingress checks=%0d", tready_checks + offer_checks + handed);
    end else begin
      $display("TEST FAILED tb_dl_ingress errors=%0d", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
