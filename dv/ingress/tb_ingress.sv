// Unit test of the UL ingress against an independent model of its deskew, check and buffer rules.
module tb_ingress;
  timeunit 1ns; timeprecision 1ps;

  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int unsigned N_PORT = N_ANT / PORT_ANT;
  localparam int unsigned SKEW = 4;
  localparam int unsigned BURST = 16;
  localparam int unsigned N_PRB = 24;
  localparam int unsigned LAST_SC = 12 * N_PRB - 1;
  localparam int unsigned SYMBOL_CYCLES = 1400;
  localparam longint TIMING_START = 100;  // cycle of the first symbol start
  localparam int unsigned ELASTIC_KEEP = 33;  // buffer entries plus the offered vector
  localparam int unsigned OFFER_DELAY = 4;  // formation to offer with an idle buffer
  localparam int unsigned TAKE_LATENCY_MAX = 10 + 4 * (BURST + 3);
  localparam int unsigned BUCKET_CAP = 4 * BURST + 3;
  localparam int unsigned N_SYMBOLS = 19;
  localparam int unsigned SUBBANDS_CUR = 3;
  localparam int unsigned SUBBANDS_NEXT = 2;
  localparam int unsigned EPOCH_SLOT = 1;
  localparam int unsigned CLOSE_DELAY = 16;
  localparam int unsigned RESTART_AFTER = 40;  // vectors of a symbol before its realignment
  localparam longint SPREAD_SYMBOL = 2;  // bursts with one port leading and one trailing by W

  typedef enum {
    SC_CLEAN,
    SC_STALLS,
    SC_ERRORS,
    SC_OVERRUN,
    SC_DRAIN,
    SC_SOFT_RESET,
    SC_HARD_RESET,
    SC_AFTER_RESET,
    SC_REALIGN
  } scenario_e;

  // ---------------------------------------------------------------------------
  // PLANNED VECTOR
  // ---------------------------------------------------------------------------
  class vector_item;
    int unsigned                 id;
    int unsigned                 symbol_index;
    longint                      t0;
    longint                      port_time         [4];
    bit                          port_skip         [4];
    bit                          port_taken        [4];
    cm_tag_t                     port_tag          [4];
    bit                          port_last         [4];
    logic         [  BEAT_W-1:0] data              [4];
    string                       error_kind;
    bit                          probe;
    bit                          dont_care;
    bit                          restart;
    logic         [ STAMP_W-1:0] stamp;
    bit                          position_valid;
    logic         [  SLOT_W-1:0] position_slot;
    logic         [SYMBOL_W-1:0] position_symbol;
    logic         [        15:0] position_abs_slot;
    cm_sym_type_e                position_sym_type;
    longint                      form_time;

    function new(int unsigned id);
      this.id    = id;
      error_kind = "none";
      probe      = 1'b0;
      dont_care  = 1'b0;
      restart    = 1'b0;
      for (int port = 0; port < 4; port++) begin
        port_skip[port]  = 1'b0;
        port_taken[port] = 1'b0;
        port_last[port]  = 1'b0;
        data[port]       = '0;
      end
    endfunction

    function longint latest_time();
      latest_time = t0;
      for (int port = 0; port < int'(N_PORT); port++) begin
        if (!port_skip[port] && port_time[port] > latest_time) latest_time = port_time[port];
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic ctl_all_enable;
  logic ctl_all_soft_reset;
  logic ctl_ing_soft_request;
  cm_static_cfg_t ctl_all_static;
  logic [N_PORT-1:0] s_ul_tvalid;
  logic [N_PORT-1:0] s_ul_tready;
  logic [N_PORT-1:0][BEAT_W-1:0] s_ul_tdata;
  logic [N_PORT-1:0][TAG_W-1:0] s_ul_tuser;
  logic [N_PORT-1:0] s_ul_tlast;
  logic tim_ing_ul_valid;
  logic tim_ing_ul_sym_start;
  logic [SLOT_W-1:0] tim_ing_ul_slot;
  logic [SYMBOL_W-1:0] tim_ing_ul_symbol;
  logic [ABS_SLOT_W-1:0] tim_ing_ul_abs_slot;
  cm_sym_type_e tim_ing_ul_sym_type;
  cm_epoch_t tim_all_ul_epoch_cur;
  cm_epoch_t tim_all_ul_epoch_next;
  logic tim_all_realign;
  logic ing_mac_vec_valid;
  logic mac_ing_vec_ready;
  cm_vec_desc_t ing_mac_vec_desc;
  logic [N_ANT-1:0][CPX_W-1:0] ing_mac_vec_data;
  cm_alarm_t ing_ctl_alarm;
  logic ing_ctl_quiet;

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

  // ---------------------------------------------------------------------------
  // CLOCK, CYCLE NUMBERS AND TIMING UNIT STAND-IN
  // ---------------------------------------------------------------------------
  longint cycle = 0;  // never reset, numbers the cycle between two rising edges
  logic [STAMP_W-1:0] stamp_count;  // the specification's counter, cleared by hardware reset

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_count <= '0;
    else stamp_count <= stamp_count + 1'b1;
  end

  function automatic cm_sym_type_e symbol_type(longint symbol_in_slot);
    if (symbol_in_slot == 13) return SYM_IDLE;
    if (symbol_in_slot % 5 == 4) return SYM_UL_SOUND;
    return SYM_UL_DATA;
  endfunction

  function automatic longint boundary(longint symbol_index);
    return TIMING_START + symbol_index * SYMBOL_CYCLES;
  endfunction

  always_comb begin
    longint index;
    longint symbol_count;
    index = cycle - TIMING_START;
    symbol_count = (index >= 0) ? index / SYMBOL_CYCLES : 0;
    tim_ing_ul_valid = index >= 0;
    tim_ing_ul_sym_start = index >= 0 && (index % SYMBOL_CYCLES) == 0;
    tim_ing_ul_symbol = SYMBOL_W'(symbol_count % 14);
    tim_ing_ul_slot = SLOT_W'((symbol_count / 14) % 20);
    tim_ing_ul_abs_slot = ABS_SLOT_W'(symbol_count / 14);
    tim_ing_ul_sym_type = symbol_type(symbol_count % 14);
  end

  function automatic scenario_e scenario(longint symbol_index);
    case (symbol_index)
      0, 1, 2, 18: return SC_CLEAN;
      3, 4: return SC_STALLS;
      5, 6, 7, 16, 17: return SC_ERRORS;
      8, 15: return SC_REALIGN;
      9: return SC_OVERRUN;
      10: return SC_DRAIN;
      11: return SC_SOFT_RESET;
      13: return SC_HARD_RESET;
      default: return SC_AFTER_RESET;
    endcase
  endfunction

  function automatic longint symbol_of_cycle(longint at_cycle);
    return (at_cycle < TIMING_START) ? 0 : (at_cycle - TIMING_START) / SYMBOL_CYCLES;
  endfunction

  // Reset windows: the reset is high or low over [start, end] inclusive
  localparam longint SOFT_RESET_START = TIMING_START + 11 * SYMBOL_CYCLES + 600;
  localparam longint SOFT_RESET_END = TIMING_START + 12 * SYMBOL_CYCLES;
  localparam longint HARD_RESET_START = TIMING_START + 13 * SYMBOL_CYCLES + 700;
  localparam longint HARD_RESET_END = TIMING_START + 14 * SYMBOL_CYCLES;
  localparam longint OVERRUN_STALL_END = TIMING_START + 10 * SYMBOL_CYCLES - 100;

  // ---------------------------------------------------------------------------
  // SCOREBOARD STATE
  // ---------------------------------------------------------------------------
  vector_item port_queue[N_PORT][$];
  vector_item model_queue[$];
  vector_item expected[$];
  vector_item dont_care_out[$];

  int errors = 0;
  int unsigned next_id = 0;
  bit ant32 = 1'b0;
  int unsigned active_ports;

  // Model alarm counts and observed pulses
  int model_tag_error = 0;
  int model_underrun = 0;
  int model_overrun = 0;
  int seen_tag_error = 0;
  int seen_underrun = 0;
  int seen_overrun = 0;

  // Check state of the model
  bit have_previous = 1'b0;
  bit restart_carry = 1'b0;
  bit symbol_open = 1'b0;
  logic [SLOT_W-1:0] previous_slot;
  logic [SYMBOL_W-1:0] previous_symbol;
  logic [SUBBAND_W-1:0] previous_subband;
  logic [SUBCARRIER_W-1:0] previous_subcarrier;
  longint last_form_time = -100;

  // Statistics
  int unsigned vectors_out = 0;
  int unsigned latency_checks = 0;
  int unsigned offer_checks = 0;
  int unsigned vector_checks = 0;
  int unsigned realign_count = 0;
  int unsigned request_probes = 0;
  longint realign_cycles[$];
  longint max_take_latency = 0;
  int unsigned error_counts[string];

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // TRAFFIC PLAN
  // ---------------------------------------------------------------------------
  longint bucket_time = 0;
  int bucket_level = BUCKET_CAP;
  longint last_t0 = 0;
  longint last_port_time[4] = '{default: 0};

  // Upstream contract: a bucket of quarter vectors refilled one per cycle
  function automatic longint bucket_take(longint candidate);
    longint level_now;
    level_now = bucket_level + (candidate - bucket_time);
    if (level_now > BUCKET_CAP) level_now = BUCKET_CAP;
    if (level_now < 4) begin
      candidate = candidate + (4 - level_now);
      level_now = 4;
    end
    bucket_level = int'(level_now) - 4;
    bucket_time  = candidate;
    return candidate;
  endfunction

  function automatic int unsigned subband_of(int unsigned subcarrier, int unsigned n_subband);
    return (subcarrier * n_subband) / (LAST_SC + 1);
  endfunction

  function automatic int unsigned subbands_at(longint symbol_index);
    return ((symbol_index / 14) >= EPOCH_SLOT) ? SUBBANDS_NEXT : SUBBANDS_CUR;
  endfunction

  function automatic string pick_error(int unsigned subcarrier, int unsigned subband);
    int unsigned draw;
    draw = $urandom_range(0, 8);
    if (N_PORT == 1 && draw >= 5) draw = $urandom_range(0, 4);
    case (draw)
      0: return "position";
      1: return "skip";
      2: return "tlast";
      3: return (subband > 0) ? "subband_dec" : "subband_high";
      4: return "subband_high";
      5: return "miss_port";
      6: return "miss_port0";
      7: return "corrupt_symbol";
      default: return "corrupt";
    endcase
  endfunction

  task automatic plan_symbol(longint symbol_index);
    scenario_e   kind;
    longint      start;
    longint      stop;
    longint      candidate;
    bit          bursty;
    bit          skewed;
    int unsigned restart_at;
    int unsigned n_subband;
    int unsigned truncate_at;
    bit          add_range_error;
    string       forced          [int unsigned];
    int unsigned last_error;

    kind  = scenario(symbol_index);
    start = boundary(symbol_index) + ((kind == SC_AFTER_RESET || symbol_index % 2 == 0) ? 2 : 20);
    stop  = boundary(symbol_index + 1);
    if (kind == SC_SOFT_RESET) stop = SOFT_RESET_START;
    if (kind == SC_HARD_RESET) stop = HARD_RESET_START;
    bursty = ($urandom_range(0, 1) && kind != SC_OVERRUN) || symbol_index == SPREAD_SYMBOL;
    restart_at = (kind == SC_REALIGN) ? RESTART_AFTER : LAST_SC + 2;
    skewed = (symbol_index != 0);
    n_subband = subbands_at(symbol_index);
    truncate_at = LAST_SC + 1;
    add_range_error = 1'b0;
    last_error = 0;

    // Every error kind at least once in the first error symbol
    if (kind == SC_ERRORS) begin
      if (symbol_index == 5) begin
        forced[20]  = "position";
        forced[40]  = "skip";
        forced[60]  = "tlast";
        forced[150] = "subband_dec";
        forced[200] = "subband_high";
        if (N_PORT > 1) begin
          forced[100] = "miss_port";
          forced[120] = "miss_port0";
          forced[140] = "corrupt";
          forced[160] = "corrupt_symbol";
        end
      end
      if (symbol_index == 6 || symbol_index == 16) add_range_error = 1'b1;
      if (symbol_index == 7 || symbol_index == 17) truncate_at = 200;
    end

    // The last symbol ends short with nothing after it, so only the timer can see it
    if (symbol_index == N_SYMBOLS - 1) truncate_at = 150;

    candidate = start;
    for (
        int unsigned index = 0;
        index <= LAST_SC + 1 + ((kind == SC_REALIGN) ? RESTART_AFTER : 0);
        index++
    ) begin
      vector_item  item;
      longint      t0;
      longint      common_time;
      int unsigned subband;
      int unsigned subcarrier;

      // A realignment restarts the symbol from subcarrier 0
      subcarrier = (index >= restart_at) ? index - restart_at : index;

      if (subcarrier >= truncate_at) break;
      if (subcarrier == LAST_SC + 1 && !add_range_error) break;

      if (subcarrier > 0) begin
        if (bursty && $urandom_range(0, 39) == 0) candidate = last_t0 + 70;
        else if (bursty) candidate = last_t0 + 1;
        else if (kind == SC_OVERRUN) candidate = last_t0 + 1;
        else candidate = last_t0 + 1 + $urandom_range(0, 3);
      end
      if (candidate <= last_t0) candidate = last_t0 + 1;
      t0 = bucket_take(candidate);
      if (t0 >= stop) break;

      item = new(next_id++);
      item.symbol_index = int'(symbol_index);
      item.t0 = t0;
      if (index == restart_at) begin
        longint realign_cycle;
        realign_cycle = t0 - longint'($urandom_range(0, 2));
        if (realign_cycle <= last_t0) realign_cycle = last_t0 + 1;
        realign_cycles.push_back(realign_cycle);
        item.restart = 1'b1;
        // The marked vector is lost at deskew in the second case, so its mark moves on
        if (symbol_index == 15 && active_ports > 1) item.error_kind = "miss_port";
      end
      subband = subband_of((subcarrier > LAST_SC) ? LAST_SC : subcarrier, n_subband);
      for (int port = 0; port < 4; port++) begin
        item.port_tag[port].slot = SLOT_W'((symbol_index / 14) % 20);
        item.port_tag[port].symbol = SYMBOL_W'(symbol_index % 14);
        item.port_tag[port].subband = SUBBAND_W'(subband);
        item.port_tag[port].subcarrier = SUBCARRIER_W'(subcarrier);
        item.port_last[port] = (subcarrier == LAST_SC);
        for (int word = 0; word < BEAT_W / 32; word++) item.data[port][word*32+:32] = $urandom();
        item.port_skip[port] = (port >= int'(active_ports));
      end

      // Errors stay clear of the symbol edges so that every model event keeps its order
      if (kind == SC_ERRORS && subcarrier >= 2 && subcarrier + 3 <= LAST_SC) begin
        if (forced.exists(subcarrier)) item.error_kind = forced[subcarrier];
        else if ($urandom_range(0, 99) < 3 && subcarrier >= last_error + 4)
          item.error_kind = pick_error(subcarrier, subband);
      end
      if (subcarrier == LAST_SC + 1) item.error_kind = "range";
      if (item.error_kind == "subband_dec" && subband == 0) item.error_kind = "subband_high";
      if (item.error_kind == "miss_port0" && active_ports < 2) item.error_kind = "skip";
      if ((item.error_kind == "miss_port" || item.error_kind == "corrupt" ||
           item.error_kind == "corrupt_symbol") && active_ports < 2)
        item.error_kind = "tlast";

      // Beat times within the skew window
      item.port_time[0] = t0;
      for (int port = 1; port < int'(active_ports); port++) begin
        longint offset;
        offset = skewed ? longint'($urandom_range(0, 2 * SKEW)) - SKEW : 0;
        if (symbol_index == SPREAD_SYMBOL && active_ports >= 3) begin
          if (port == 1) offset = SKEW;
          if (port == int'(active_ports) - 1) offset = -longint'(SKEW);
        end
        if (kind == SC_AFTER_RESET && subcarrier == 0) offset = 0;
        item.port_time[port] = t0 + offset;
        if (item.port_time[port] <= last_port_time[port])
          item.port_time[port] = last_port_time[port] + 1;
      end

      case (item.error_kind)
        "position": begin
          for (int port = 0; port < 4; port++)
          item.port_tag[port].slot = SLOT_W'((symbol_index / 14 + 1) % 20);
        end
        "skip": begin
          for (int port = 0; port < 4; port++) item.port_skip[port] = 1'b1;
        end
        "tlast": begin
          for (int port = 0; port < 4; port++) item.port_last[port] = 1'b1;
        end
        "subband_dec": begin
          for (int port = 0; port < 4; port++)
          item.port_tag[port].subband = SUBBAND_W'(subband - 1);
        end
        "subband_high": begin
          for (int port = 0; port < 4; port++) item.port_tag[port].subband = SUBBAND_W'(n_subband);
        end
        "miss_port": begin
          item.port_skip[$urandom_range(1, active_ports-1)] = 1'b1;
        end
        "miss_port0": begin
          // Orphans arrive together so that they leave as one event
          item.port_skip[0] = 1'b1;
          common_time = t0;
          for (int port = 1; port < int'(active_ports); port++) begin
            if (last_port_time[port] + 1 > common_time) common_time = last_port_time[port] + 1;
          end
          for (int port = 1; port < int'(active_ports); port++) item.port_time[port] = common_time;
        end
        "corrupt": begin
          int unsigned victim;
          victim = $urandom_range(0, active_ports - 1);
          item.port_tag[victim].subband = item.port_tag[victim].subband ^ 1'b1;
        end
        "corrupt_symbol": begin
          int unsigned victim;
          victim = $urandom_range(0, active_ports - 1);
          item.port_tag[victim].symbol = item.port_tag[victim].symbol ^ 1'b1;
        end
        default: ;
      endcase

      // Errors are kept apart, because two neighbours interact at deskew
      if (item.error_kind != "none") begin
        last_error = subcarrier;
        if (!error_counts.exists(item.error_kind)) error_counts[item.error_kind] = 0;
        error_counts[item.error_kind]++;
      end

      last_t0 = t0;
      for (int port = 0; port < int'(active_ports); port++) begin
        if (!item.port_skip[port] || port == 0) begin
          if (item.port_time[port] > last_port_time[port])
            last_port_time[port] = item.port_time[port];
        end
      end

      // A copy one cycle early probes the first cycle after a reset
      if (kind == SC_AFTER_RESET && subcarrier == 0) begin
        vector_item probe_item;
        probe_item = new(next_id++);
        probe_item.probe = 1'b1;
        probe_item.t0 = t0 - 1;
        for (int port = 0; port < 4; port++) begin
          probe_item.port_time[port] = t0 - 1;
          probe_item.port_tag[port] = item.port_tag[port];
          probe_item.port_last[port] = item.port_last[port];
          probe_item.data[port] = item.data[port];
          probe_item.port_skip[port] = (port >= int'(active_ports));
        end
        for (int port = 0; port < int'(N_PORT); port++) begin
          if (!probe_item.port_skip[port]) port_queue[port].push_back(probe_item);
        end
      end

      for (int port = 0; port < int'(N_PORT); port++) begin
        if (!item.port_skip[port]) port_queue[port].push_back(item);
      end
      model_queue.push_back(item);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MODEL OF THE TAG CHECKS AND THE BUFFER
  // ---------------------------------------------------------------------------
  function automatic bit model_check(vector_item item);
    cm_tag_t                        tag;
    bit                             last;
    bit                             new_symbol;
    logic        [SUBCARRIER_W-1:0] expected_subcarrier;
    logic        [  ABS_SLOT_W-1:0] distance;
    int unsigned                    n_subband;
    bit                             ok;

    tag = item.port_tag[0];
    last = item.port_last[0];
    new_symbol = !have_previous || item.restart || restart_carry || tag.slot != previous_slot ||
        tag.symbol != previous_symbol;
    restart_carry = 1'b0;
    if (new_symbol && symbol_open) model_underrun++;
    expected_subcarrier = new_symbol ? '0 : previous_subcarrier + 1'b1;
    distance = item.position_abs_slot - ABS_SLOT_W'(EPOCH_SLOT);
    n_subband = distance[ABS_SLOT_W-1] ? SUBBANDS_CUR : SUBBANDS_NEXT;

    ok = item.position_valid && tag.slot == item.position_slot &&
        tag.symbol == item.position_symbol;
    ok = ok && tag.subcarrier == expected_subcarrier && tag.subcarrier <= LAST_SC;
    ok = ok && last == (tag.subcarrier == LAST_SC);
    ok = ok && tag.subband < n_subband && (new_symbol || tag.subband >= previous_subband);

    have_previous = 1'b1;
    symbol_open = !last;
    previous_slot = tag.slot;
    previous_symbol = tag.symbol;
    previous_subband = tag.subband;
    previous_subcarrier = tag.subcarrier;
    return ok;
  endfunction

  task automatic model_step();
    bit checked_now;
    checked_now = 1'b0;

    while (model_queue.size() != 0) begin
      vector_item item;
      longint     form_time;
      bit         complete;

      item = model_queue[0];
      form_time = item.latest_time() + 2;
      if (form_time <= last_form_time) form_time = last_form_time + 1;
      if (form_time + 1 > cycle) break;
      void'(model_queue.pop_front());
      if (item.dont_care) continue;

      complete = 1'b1;
      for (int port = 0; port < int'(active_ports); port++) begin
        if (!item.port_skip[port] && !item.port_taken[port]) complete = 1'b0;
      end
      if (!complete) begin
        fail($sformatf("vector %0d lost a beat outside a reset", item.id));
        continue;
      end

      case (item.error_kind)
        "miss_port", "miss_port0": begin
          model_underrun++;
          if (item.restart) restart_carry = 1'b1;
        end
        "corrupt", "corrupt_symbol": model_tag_error++;
        "skip": ;
        default: begin
          item.form_time = form_time;
          last_form_time = form_time;
          if (form_time + 1 == cycle) checked_now = 1'b1;
          if (model_check(item)) begin
            if (scenario(item.symbol_index) == SC_OVERRUN && form_time + 1 >= OVERRUN_STALL_END)
              fail("overrun symbol plan runs past the stall");
            // A take in the cycle of the check does not make room
            if (expected.size() + (took_now ? 1 : 0) >= ELASTIC_KEEP) model_overrun++;
            else expected.push_back(item);
          end else begin
            model_tag_error++;
          end
        end
      endcase
    end

    // Short symbol seen by the timer, unless a vector is at the check
    if (cycle >= TIMING_START + CLOSE_DELAY &&
        (cycle - TIMING_START) % SYMBOL_CYCLES == CLOSE_DELAY && !checked_now &&
        !in_reset_at(
            cycle - CLOSE_DELAY
        )) begin
      if (symbol_open &&
          (previous_slot != tim_ing_ul_slot || previous_symbol != tim_ing_ul_symbol)) begin
        model_underrun++;
        symbol_open = 1'b0;
      end
    end
  endtask

  function automatic bit in_reset_at(longint at_cycle);
    return (at_cycle >= SOFT_RESET_START && at_cycle <= SOFT_RESET_END) ||
        (at_cycle >= HARD_RESET_START && at_cycle <= HARD_RESET_END);
  endfunction

  task automatic model_reset();
    have_previous  = 1'b0;
    restart_carry  = 1'b0;
    symbol_open    = 1'b0;
    last_form_time = -100;
    foreach (expected[index]) dont_care_out.push_back(expected[index]);
    expected.delete();
    foreach (model_queue[index]) model_queue[index].dont_care = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // DRIVERS, MAC STAND-IN AND MONITORS
  // ---------------------------------------------------------------------------
  longint mac_busy_until = 0;
  longint offer_start = -1;
  longint previous_take = -100;
  bit tready_model = 1'b0;
  bit soft_reset_previous = 1'b0;
  bit took_now = 1'b0;

  task automatic drive_ports();
    for (int port = 0; port < int'(N_PORT); port++) begin
      s_ul_tvalid[port] = 1'b0;
      s_ul_tdata[port]  = '0;
      s_ul_tuser[port]  = '0;
      s_ul_tlast[port]  = 1'b0;

      // Idle ports of a 32-antenna run carry noise
      if (port >= int'(active_ports)) begin
        s_ul_tvalid[port] = $urandom_range(0, 1);
        for (int word = 0; word < BEAT_W / 32; word++) s_ul_tdata[port][word*32+:32] = $urandom();
        s_ul_tuser[port] = TAG_W'($urandom());
        s_ul_tlast[port] = $urandom_range(0, 1);
        continue;
      end

      // A beat on every port in the first cycle of the soft reset must not be taken
      if (cycle == SOFT_RESET_START) begin
        s_ul_tvalid[port] = 1'b1;
        for (int word = 0; word < BEAT_W / 32; word++) s_ul_tdata[port][word*32+:32] = $urandom();
        s_ul_tuser[port] = TAG_W'($urandom());
        if (s_ul_tready[port]) fail($sformatf("port %0d ready in the first soft reset cycle", port));
        else request_probes++;
      end

      if (port_queue[port].size() == 0) continue;
      if (port_queue[port][0].port_time[port] < cycle) begin
        fail($sformatf("testbench missed a beat time on port %0d", port));
        void'(port_queue[port].pop_front());
        continue;
      end
      if (port_queue[port][0].port_time[port] != cycle) continue;

      begin
        vector_item item;
        item = port_queue[port].pop_front();
        s_ul_tvalid[port] = 1'b1;
        s_ul_tdata[port] = item.data[port];
        s_ul_tuser[port] = item.port_tag[port];
        s_ul_tlast[port] = item.port_last[port];
        if (item.probe) begin
          if (s_ul_tready[port])
            fail($sformatf("port %0d ready in the first cycle after reset", port));
        end else if (s_ul_tready[port]) begin
          item.port_taken[port] = 1'b1;
          if (port == 0) begin
            item.stamp             = stamp_count;
            item.position_valid    = tim_ing_ul_valid;
            item.position_slot     = tim_ing_ul_slot;
            item.position_symbol   = tim_ing_ul_symbol;
            item.position_abs_slot = tim_ing_ul_abs_slot;
            item.position_sym_type = tim_ing_ul_sym_type;
          end
        end
      end
    end
  endtask

  function automatic int unsigned mac_cost(cm_sym_type_e sym_type);
    case (sym_type)
      SYM_UL_DATA: return 2;
      SYM_UL_SOUND: return 4;
      default: return 1;
    endcase
  endfunction

  function automatic bit same_vector(vector_item item);
    cm_vec_desc_t desc;
    desc.tag      = item.port_tag[0];
    desc.last     = item.port_last[0];
    desc.sym_type = item.position_sym_type;
    desc.abs_slot = item.position_abs_slot;
    desc.arrival  = item.stamp;
    if (ing_mac_vec_desc !== desc) return 1'b0;
    for (int port = 0; port < int'(N_PORT); port++) begin
      logic [BEAT_W-1:0] want;
      want = (port < int'(active_ports)) ? item.data[port] : '0;
      if (ing_mac_vec_data[port*PORT_ANT+:PORT_ANT] !== want) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drive_mac_and_monitor();
    scenario_e kind;
    kind = scenario(symbol_of_cycle(cycle));
    took_now = 1'b0;

    case (kind)
      SC_STALLS: mac_ing_vec_ready = cycle >= mac_busy_until && $urandom_range(0, 99) < 60;
      SC_OVERRUN:
      mac_ing_vec_ready = (cycle >= OVERRUN_STALL_END || cycle % 8 == 0) && cycle >= mac_busy_until;
      default: mac_ing_vec_ready = cycle >= mac_busy_until;
    endcase

    if (!rst_n) return;
    // A soft reset may withdraw an offer without a transfer
    if (!ing_mac_vec_valid) offer_start = -1;
    else if (offer_start < 0) offer_start = cycle;
    if (!(ing_mac_vec_valid && mac_ing_vec_ready)) return;

    // Transfer at the end of this cycle
    took_now = 1'b1;
    // Random stalls on top of 2 cycles a vector keep the stand-in faster than the contract rate
    mac_busy_until = cycle + ((kind == SC_STALLS) ? 2 : mac_cost(ing_mac_vec_desc.sym_type));
    vectors_out++;
    if (expected.size() != 0 && same_vector(expected[0])) begin
      vector_item item;
      scenario_e  item_kind;
      item = expected.pop_front();
      vector_checks++;
      item_kind = scenario(item.symbol_index);
      if (item_kind == SC_CLEAN || item_kind == SC_AFTER_RESET) begin
        latency_checks++;
        if (cycle - item.t0 > max_take_latency) max_take_latency = cycle - item.t0;
        if (cycle - item.t0 > TAKE_LATENCY_MAX)
          fail($sformatf(
               "vector %0d taken %0d cycles after its port 0 beat", item.id, cycle - item.t0));
      end
      if ((item_kind == SC_CLEAN || item_kind == SC_AFTER_RESET) &&
          previous_take < item.form_time + 3) begin
        offer_checks++;
        if (offer_start != item.form_time + OFFER_DELAY)
          fail($sformatf(
               "vector %0d offered in cycle %0d, expected %0d",
               item.id,
               offer_start,
               item.form_time + OFFER_DELAY
               ));
      end
    end else begin
      int found;
      found = -1;
      foreach (dont_care_out[index]) begin
        if (found < 0 && same_vector(dont_care_out[index])) found = index;
      end
      if (found >= 0) dont_care_out.delete(found);
      else begin
        fail($sformatf(
             "unexpected vector %p (expected %0d queued%s)",
             ing_mac_vec_desc,
             expected.size(),
             (expected.size() != 0) ? $sformatf(
                 ", head tag %p arrival %0d", expected[0].port_tag[0], expected[0].stamp
             ) : ""
             ));
      end
    end
    previous_take = cycle;
    offer_start   = -1;
  endtask

  task automatic check_controls();
    bit tready_expected;
    tready_expected = rst_n && tready_model;
    for (int port = 0; port < int'(N_PORT); port++) begin
      if (s_ul_tready[port] !== tready_expected)
        fail($sformatf("tready of port %0d is %b", port, s_ul_tready[port]));
    end
    if (rst_n && ing_ctl_quiet !== (ctl_all_soft_reset && soft_reset_previous))
      fail($sformatf("quiet is %b", ing_ctl_quiet));
    if (rst_n && ctl_all_soft_reset && soft_reset_previous && ing_mac_vec_valid)
      fail("vector offered during soft reset");
    tready_model = rst_n && ctl_all_enable && !ctl_all_soft_reset && !ctl_ing_soft_request;
    soft_reset_previous = rst_n && ctl_all_soft_reset;

    if (rst_n) begin
      if (ing_ctl_alarm.tag_error) seen_tag_error++;
      if (ing_ctl_alarm.underrun) seen_underrun++;
      if (ing_ctl_alarm.overrun) seen_overrun++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    ant32 = $test$plusargs("ant32") && N_PORT == 4;
    active_ports = ant32 ? 2 : N_PORT;

    rst_n = 1'b0;
    ctl_all_enable = 1'b0;
    ctl_all_soft_reset = 1'b0;
    ctl_ing_soft_request = 1'b0;
    ctl_all_static = '0;
    ctl_all_static.ant64 = !ant32;
    ctl_all_static.n_prb = 9'(N_PRB);
    ctl_all_static.scs30 = 1'b1;
    tim_all_ul_epoch_cur = '0;
    tim_all_ul_epoch_cur.cfg.n_subband = 3'(SUBBANDS_CUR);
    tim_all_ul_epoch_next = '0;
    tim_all_ul_epoch_next.cfg.n_subband = 3'(SUBBANDS_NEXT);
    tim_all_ul_epoch_next.first_slot = ABS_SLOT_W'(EPOCH_SLOT);
    tim_all_realign = 1'b0;
    s_ul_tvalid = '0;
    s_ul_tdata = '0;
    s_ul_tuser = '0;
    s_ul_tlast = '0;
    mac_ing_vec_ready = 1'b0;

    // Every signal changes on the falling edge, during cycle "cycle"
    while (cycle < boundary(
        N_SYMBOLS
    ) + 400) begin
      @(negedge clk);
      if (cycle == 5) rst_n = 1'b1;
      if (cycle == 10) ctl_all_enable = 1'b1;

      // Resets in mid-traffic, each ending so the next symbol can start at once
      // The register write is in its access phase in the cycle before the soft reset
      ctl_ing_soft_request = cycle == SOFT_RESET_START - 1;
      ctl_all_soft_reset = cycle >= SOFT_RESET_START && cycle <= SOFT_RESET_END;
      if (cycle == SOFT_RESET_START) model_reset();
      if (cycle == HARD_RESET_START) begin
        rst_n = 1'b0;
        model_reset();
      end
      if (cycle == HARD_RESET_END + 1) rst_n = 1'b1;

      for (longint symbol_index = 0; symbol_index < N_SYMBOLS; symbol_index++) begin
        if (cycle == boundary(symbol_index) - 40) plan_symbol(symbol_index);
      end

      tim_all_realign = realign_cycles.size() != 0 && realign_cycles[0] == cycle;
      if (tim_all_realign) begin
        void'(realign_cycles.pop_front());
        realign_count++;
      end

      drive_ports();
      drive_mac_and_monitor();
      model_step();

      // Combinational outputs settle after the inputs of this cycle
      #0.2;
      check_controls();
    end

    // ---------------------------------------------------------------------------
    // RESULTS
    // ---------------------------------------------------------------------------
    if (expected.size() != 0) fail($sformatf("%0d expected vectors never left", expected.size()));
    if (model_queue.size() != 0)
      fail($sformatf("%0d planned vectors unprocessed", model_queue.size()));
    if (seen_tag_error != model_tag_error)
      fail($sformatf("tag_error pulses %0d, model %0d", seen_tag_error, model_tag_error));
    if (seen_underrun != model_underrun)
      fail($sformatf("underrun pulses %0d, model %0d", seen_underrun, model_underrun));
    if (seen_overrun != model_overrun)
      fail($sformatf("overrun pulses %0d, model %0d", seen_overrun, model_overrun));
    if (model_overrun == 0) fail("overrun never exercised");
    if (latency_checks == 0 || offer_checks == 0) fail("latency never checked");
    if (realign_count != 2) fail($sformatf("%0d realignments driven, 2 planned", realign_count));
    if (request_probes != active_ports)
      fail($sformatf("%0d ports probed in the first soft reset cycle", request_probes));

    $display("ingress N_ANT=%0d ports=%0d: %0d vectors planned, %0d taken by the MAC stand-in",
             N_ANT, active_ports, next_id, vectors_out);
    $display("alarms: tag_error %0d, underrun %0d, overrun %0d (model %0d, %0d, %0d)",
             seen_tag_error, seen_underrun, seen_overrun, model_tag_error, model_underrun,
             model_overrun);
    foreach (error_counts[kind]) $display("injected %s: %0d", kind, error_counts[kind]);
    $display(
        "latency: %0d vectors checked, max port 0 beat to take %0d cycles (bound %0d), %0d offer cycles exact",
        latency_checks, max_take_latency, TAKE_LATENCY_MAX, offer_checks);
    if (errors == 0) begin
      $display("TEST PASSED tb_ingress checks=%0d",
               vector_checks + latency_checks + offer_checks + 3);
    end else begin
      $display("TEST FAILED tb_ingress errors=%0d", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
