// Unit testbench of the covariance store against an entry-by-entry model.
module tb_cov_store;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int unsigned N_SUB = SUBBAND_MAX;
  localparam int unsigned GUARD = 64;
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 2 * MAC_ACC_W;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned WORDS = (ENTRIES + LANES - 1) / LANES;
  localparam int unsigned RING = 8;  // model slots, indexed by absolute slot modulo RING
  localparam int ANY = -1;  // beat intent left to the rule model

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  logic                                        ctl_all_enable;
  logic                                        ctl_all_soft_reset;
  cm_static_cfg_t                              ctl_all_static;
  cm_epoch_t                                   tim_all_ul_epoch_cur;
  cm_epoch_t                                   tim_all_ul_epoch_next;
  logic                                        tim_ws_ul_slot_start;
  logic           [ABS_SLOT_W-1:0]             tim_ws_ul_abs_slot;
  logic                                        tim_all_realign;
  logic                                        mac_cov_drain_valid;
  logic                                        cov_mac_drain_ready;
  logic           [ SUBBAND_W-1:0]             mac_cov_drain_subband;
  logic           [ABS_SLOT_W-1:0]             mac_cov_drain_abs_slot;
  logic           [          11:0]             mac_cov_drain_entry_base;
  logic           [     LANES-1:0][LANE_W-1:0] mac_cov_drain_entry;
  logic                                        cov_seq_occ_valid;
  logic                                        seq_cov_occ_take;
  logic                                        cov_seq_occ_bank;
  logic           [ABS_SLOT_W-1:0]             cov_seq_occ_abs_slot;
  cm_epoch_cfg_t                               cov_seq_occ_cfg;
  logic                                        cov_seq_occ_cold;
  logic                                        seq_cov_avg_start;
  logic                                        seq_cov_avg_bank;
  logic           [ SUBBAND_W-1:0]             seq_cov_avg_subband;
  logic           [           3:0]             seq_cov_avg_k;
  logic                                        seq_cov_avg_release;
  logic                                        cov_seq_avg_done;
  logic                                        cov_seq_avg_restart;
  logic           [SUBBAND_MAX-1:0]            cov_seq_avg_clear;
  logic signed    [          54:0]             cov_seq_trace;
  logic                                        nrm_cov_rd_valid;
  logic           [ SUBBAND_W-1:0]             nrm_cov_rd_subband;
  logic           [           7:0]             nrm_cov_rd_word;
  logic           [   2*LANES-1:0][LANE_W-1:0] cov_nrm_rd_data;
  cm_alarm_t                                   cov_ctl_alarm;
  logic                                        cov_ctl_quiet;

  cm_cov_store #(
      .N_ANT      (N_ANT),
      .CLOSE_GUARD(GUARD)
  ) u_dut (
      .*
  );

  // Reset falls before the first clock edge, so a random start state is cleared
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  longint acc_model      [   RING] [  N_SUB][ENTRIES] [2];
  longint avg_model      [  N_SUB] [ENTRIES][      2];
  bit     avg_valid_model[  N_SUB];
  bit     diagonal       [ENTRIES];
  int     errors;
  int     no_bank_alarms;
  int     checks;

  function automatic void build_diagonal();
    int unsigned start;
    start = 0;
    for (int e = 0; e < ENTRIES; e++) diagonal[e] = 1'b0;
    for (int r = 0; r < N_ANT; r++) begin
      diagonal[start] = 1'b1;
      start += N_ANT - r;
    end
  endfunction

  function automatic void clear_slot(int unsigned slot);
    for (int s = 0; s < N_SUB; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        acc_model[slot%RING][s][e][0] = 0;
        acc_model[slot%RING][s][e][1] = 0;
      end
    end
  endfunction

  function automatic longint random_value(bit nonnegative);
    longint value;
    value = {$urandom, $urandom};
    value = value >>> 25;  // 39-bit signed
    if (nonnegative && value < 0) value = -value;
    return value;
  endfunction

  // Written with the exact rounding of the specification: add 2^(k-1), shift arithmetically
  function automatic longint average(longint avg, longint acc, int k);
    longint offset;
    offset = (k == 0) ? 0 : (longint'(1) <<< (k - 1));
    return avg + ((acc - avg + offset) >>> k);
  endfunction

  always @(posedge clk) begin
    if (rst_n && cov_ctl_alarm.no_bank) no_bank_alarms++;
    if (rst_n) begin
      cm_alarm_t other;
      other = cov_ctl_alarm;
      other.no_bank = 1'b0;
      if (other != '0) begin
        $error("cov store raised an alarm other than no_bank");
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AVG VALID CLEARS
  // ---------------------------------------------------------------------------
  // A pass is open from its start until its trace is handed over. The antenna count is the 64-antenna
  // build's own setting, so only there does a change clear every subband.
  bit          pass_open       [N_SUB];
  logic        ant64_previous;
  int unsigned clears_all;
  int unsigned clears_single;
  int unsigned ant64_changes;

  always @(posedge clk or negedge rst_n) begin
    logic [SUBBAND_MAX-1:0] expected;
    if (!rst_n) begin
      foreach (pass_open[s]) pass_open[s] = 1'b0;
      ant64_previous = 1'b1;
    end else begin
      expected = '0;
      if (ctl_all_static.ant64 !== ant64_previous) begin
        ant64_changes++;
        if (N_ANT == 64) expected = '1;
      end
      for (int s = 0; s < N_SUB; s++) begin
        if (ctl_all_soft_reset && pass_open[s] && !cov_seq_avg_done) expected[s] = 1'b1;
      end
      if (cov_seq_avg_clear !== expected) begin
        $error("AVG valid clears %b, expected %b", cov_seq_avg_clear, expected);
        errors++;
      end
      if (cov_seq_avg_clear == '1) clears_all++;
      else if ($onehot(cov_seq_avg_clear)) clears_single++;
      if (cov_seq_avg_done || ctl_all_soft_reset) begin
        foreach (pass_open[s]) pass_open[s] = 1'b0;
      end
      if (seq_cov_avg_start && !ctl_all_soft_reset) pass_open[seq_cov_avg_subband] = 1'b1;
      ant64_previous = ctl_all_static.ant64;
    end
  end

  // ---------------------------------------------------------------------------
  // OCCASION RULES
  // ---------------------------------------------------------------------------
  typedef enum {
    MODEL_FREE,
    MODEL_OPEN,
    MODEL_CLOSED,
    MODEL_BUSY
  } model_bank_e;

  localparam int unsigned OFFER_LATENCY = 8;  // cycles for the last beats of a closed bank to be written

  model_bank_e model_bank          [2];
  int unsigned model_bank_slot     [2];
  int          model_closed_order  [$];
  longint      model_closed_at;
  bit          model_open_valid;
  bit          model_open_bank;
  bit          model_newest_valid;
  int unsigned model_newest;
  bit          model_shut_valid;
  int unsigned model_shut;
  longint      model_guard_end     [$];
  int unsigned model_guard_slot    [$];
  bit          model_release_pending;
  longint      model_release_at;
  bit          model_release_bank;
  int          model_no_bank;
  int          model_late_drops;
  bit          model_last_accept;
  bit          model_mark_pending;  // a skip since the last open
  bit          model_bank_marked   [2];
  bit          model_ant64;
  int          marked_offers;
  bit          last_taken_cold;
  longint      model_last_take_cycle;
  longint      model_cycle;
  longint      last_start_cycle;
  bit          offer_reported;

  // Slots compare modulo 2^16
  function automatic bit slot_before(int unsigned a, int unsigned b);
    return $signed(16'(a - b)) < 0;
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < 2; b++) model_bank[b] = MODEL_FREE;
    model_closed_order.delete();
    model_open_valid = 1'b0;
    model_newest_valid = 1'b0;
    model_shut_valid = 1'b0;
    model_guard_end.delete();
    model_guard_slot.delete();
    model_release_pending = 1'b0;
    model_no_bank = 0;
    model_late_drops = 0;
    model_last_accept = 1'b0;
    model_mark_pending = 1'b0;
    model_ant64 = 1'b1;
    model_last_take_cycle = -1;
    model_cycle = 0;
  endfunction

  function automatic void model_close(int bank);
    model_bank[bank] = MODEL_CLOSED;
    if (model_closed_order.size() == 0) model_closed_at = model_cycle;
    model_closed_order.push_back(bank);
  endfunction

  function automatic void model_accumulate(int unsigned slot);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      int unsigned e;
      longint re;
      longint im;
      e  = 32'(mac_cov_drain_entry_base) + lane;
      re = longint'($signed(mac_cov_drain_entry[lane][MAC_ACC_W-1:0]));
      im = longint'($signed(mac_cov_drain_entry[lane][LANE_W-1:MAC_ACC_W]));
      if (e < ENTRIES) begin
        acc_model[slot%RING][mac_cov_drain_subband][e][0] += re;
        if (!diagonal[e]) acc_model[slot%RING][mac_cov_drain_subband][e][1] += im;
      end
    end
  endfunction

  // Ports against the rules, then the rules for this cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit          active;
      bit          ant_change;
      bit          take;
      bit          close_now;
      bit          open_new;
      bit          free_now;
      int          free_bank;
      int unsigned slot;
      model_cycle++;

      // An antenna count change abandons what a soft reset would, but for a taken occasion, and offers nothing
      ant_change  = (N_ANT == 64) && (ctl_all_static.ant64 !== model_ant64);
      model_ant64 = ctl_all_static.ant64;

      // offers, each wrong offer reported once
      if (cov_seq_occ_valid) begin
        if (offer_reported) begin
        end else if (ant_change) begin
          offer_reported = 1'b1;
          $error("cycle %0d: occasion of slot %0d offered in the cycle of an antenna count change", model_cycle,
                 cov_seq_occ_abs_slot);
          errors++;
        end else if (model_closed_order.size() == 0) begin
          offer_reported = 1'b1;
          $error("cycle %0d: occasion of slot %0d offered, no occasion closed", model_cycle, cov_seq_occ_abs_slot);
          errors++;
        end else if (cov_seq_occ_bank != model_closed_order[0][0] ||
                     cov_seq_occ_abs_slot != ABS_SLOT_W'(model_bank_slot[model_closed_order[0]])) begin
          offer_reported = 1'b1;
          $error("cycle %0d: offered bank %0d slot %0d, expected bank %0d slot %0d", model_cycle, cov_seq_occ_bank,
                 cov_seq_occ_abs_slot, model_closed_order[0], model_bank_slot[model_closed_order[0]]);
          errors++;
        end else if (cov_seq_occ_cold !== model_bank_marked[model_closed_order[0]]) begin
          offer_reported = 1'b1;
          $error("cycle %0d: slot %0d offered with skip mark %0b, expected %0b", model_cycle, cov_seq_occ_abs_slot,
                 cov_seq_occ_cold, model_bank_marked[model_closed_order[0]]);
          errors++;
        end
      end else if (model_closed_order.size() != 0 && !ctl_all_soft_reset && !ant_change &&
                   model_cycle > model_closed_at + OFFER_LATENCY) begin
        $error("cycle %0d: slot %0d closed in cycle %0d and not offered", model_cycle,
               model_bank_slot[model_closed_order[0]], model_closed_at);
        errors++;
        model_closed_at = model_cycle;
      end

      if (!cov_seq_occ_valid || seq_cov_occ_take) offer_reported = 1'b0;

      active = ctl_all_enable && !ctl_all_soft_reset && !ant_change;
      take   = mac_cov_drain_valid && cov_mac_drain_ready;
      slot   = 32'(mac_cov_drain_abs_slot);
      if (take) begin
        model_last_take_cycle = model_cycle;
        model_last_accept     = 1'b0;
      end

      // A bank that closes or is abandoned in this cycle is not free until the next
      free_now  = (model_bank[0] == MODEL_FREE) || (model_bank[1] == MODEL_FREE);
      free_bank = (model_bank[0] == MODEL_FREE) ? 0 : 1;

      if (ctl_all_soft_reset) begin
        for (int b = 0; b < 2; b++) model_bank[b] = MODEL_FREE;
        model_closed_order.delete();
        model_open_valid      = 1'b0;
        model_release_pending = 1'b0;
        model_mark_pending    = 1'b0;
      end else begin
        // sequencer
        if (seq_cov_occ_take && model_closed_order.size() != 0) begin
          model_bank[model_closed_order[0]] = MODEL_BUSY;
          void'(model_closed_order.pop_front());
          if (model_closed_order.size() != 0) model_closed_at = model_cycle;
        end
        if (ant_change) begin
          for (int b = 0; b < 2; b++) if (model_bank[b] != MODEL_BUSY) model_bank[b] = MODEL_FREE;
          model_closed_order.delete();
          model_open_valid = 1'b0;
        end
        if (seq_cov_avg_start && seq_cov_avg_release) begin
          model_release_pending = 1'b1;
          model_release_at      = model_cycle + WORDS;
          model_release_bank    = seq_cov_avg_bank;
        end else if (model_release_pending && model_cycle == model_release_at) begin
          model_bank[model_release_bank] = MODEL_FREE;
          model_release_pending = 1'b0;
        end

        // closes by the guard, the closed slots and the realignment
        close_now = 1'b0;
        open_new  = 1'b0;
        if (ctl_all_enable && model_open_valid) begin
          for (int g = 0; g < model_guard_end.size(); g++) begin
            if (model_guard_end[g] == model_cycle &&
                slot_before(model_bank_slot[model_open_bank], model_guard_slot[g])) begin
              close_now = 1'b1;
            end
          end
          if (model_shut_valid && slot_before(model_bank_slot[model_open_bank], model_shut)) close_now = 1'b1;
        end

        // the beat
        if (take && active) begin
          if (model_shut_valid && slot_before(slot, model_shut)) begin
            model_late_drops++;
          end else if (!model_newest_valid || slot_before(model_newest, slot)) begin
            if (model_open_valid) close_now = 1'b1;
            model_newest_valid = 1'b1;
            model_newest = slot;
            if (free_now) begin
              model_last_accept = 1'b1;
              open_new = 1'b1;
              clear_slot(slot);
              model_accumulate(slot);
            end else begin
              model_no_bank++;
              model_mark_pending = 1'b1;
            end
          end else if (slot == model_newest && model_open_valid && !tim_all_realign) begin
            model_last_accept = 1'b1;
            model_accumulate(slot);
          end
        end

        if (model_open_valid && tim_all_realign) begin
          model_bank[model_open_bank] = MODEL_FREE;
          model_open_valid = 1'b0;
        end else if (model_open_valid && close_now) begin
          model_close(model_open_bank);
          model_open_valid = 1'b0;
        end
        if (open_new) begin
          model_bank[free_bank] = MODEL_OPEN;
          model_bank_slot[free_bank] = slot;
          model_bank_marked[free_bank] = model_mark_pending;
          model_mark_pending = 1'b0;
          model_open_valid = 1'b1;
          model_open_bank = free_bank;
        end
      end

      // guards and closed slots
      for (int g = model_guard_end.size() - 1; g >= 0; g--) begin
        if (model_guard_end[g] == model_cycle) begin
          model_shut_valid = 1'b1;
          model_shut = model_guard_slot[g];
          model_guard_end.delete(g);
          model_guard_slot.delete(g);
        end
      end
      if (tim_ws_ul_slot_start) begin
        model_guard_end.push_back(model_cycle + GUARD);
        model_guard_slot.push_back(32'(tim_ws_ul_abs_slot));
      end
      if (!ctl_all_enable) begin
        model_newest_valid = 1'b0;
        model_shut_valid = 1'b0;
        model_guard_end.delete();
        model_guard_slot.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN DRIVER (inputs change on the falling edge)
  // ---------------------------------------------------------------------------
  task automatic drive_beat(int unsigned slot, int unsigned subband, int unsigned word);
    mac_cov_drain_valid      = 1'b1;
    mac_cov_drain_subband    = SUBBAND_W'(subband);
    mac_cov_drain_abs_slot   = ABS_SLOT_W'(slot);
    mac_cov_drain_entry_base = 12'(word * LANES);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      int unsigned e;
      longint re;
      longint im;
      e  = word * LANES + lane;
      re = 0;
      im = 0;
      if (e < ENTRIES) begin
        re = random_value(diagonal[e]);
        im = random_value(1'b0);  // also on the diagonal, where the store must drop it
      end
      mac_cov_drain_entry[lane] = {im[MAC_ACC_W-1:0], re[MAC_ACC_W-1:0]};
    end
  endtask

  // The case states whether it expects the beat taken, and the rule model must agree
  task automatic check_intent(int expect_taken, int unsigned slot);
    if (expect_taken != ANY && int'(model_last_accept) != expect_taken) begin
      $error("slot %0d beat in cycle %0d: model %0s it, case expects it %0s", slot, model_last_take_cycle,
             model_last_accept ? "accepts" : "drops", expect_taken ? "accepted" : "dropped");
      errors++;
    end
  endtask

  // Scrambled order sends the even words first, so beats of one parity meet back to back
  task automatic send_run(int unsigned slot, int unsigned subband, int expect_taken, bit gaps, bit scrambled = 1'b0);
    for (int unsigned index = 0; index < WORDS; index++) begin
      bit taken;
      int unsigned word;
      word = index;
      if (scrambled) word = (2 * index < WORDS) ? 2 * index : 2 * index - (2 * ((WORDS + 1) / 2)) + 1;
      if (gaps && ($urandom % 5 == 0)) begin
        repeat (1 + $urandom % 2) @(negedge clk);
      end
      drive_beat(slot, subband, word);
      taken = 1'b0;
      while (!taken) begin
        taken = cov_mac_drain_ready;
        @(negedge clk);
      end
      mac_cov_drain_valid = 1'b0;
      check_intent(expect_taken, slot);
    end
  endtask

  // One beat taken exactly in the given model cycle
  task automatic send_beat_at(longint when, int unsigned slot, int unsigned subband, int unsigned word,
                              bit expect_taken);
    if (model_cycle >= when) begin
      $error("beat for cycle %0d requested in cycle %0d", when, model_cycle);
      errors++;
      return;
    end
    while (model_cycle < when - 1) @(negedge clk);
    drive_beat(slot, subband, word);
    @(negedge clk);
    mac_cov_drain_valid = 1'b0;
    if (model_last_take_cycle != when) begin
      $error("beat of slot %0d not taken in cycle %0d", slot, when);
      errors++;
    end
    check_intent(expect_taken, slot);
  endtask

  task automatic slot_start(int unsigned slot, bit realign = 1'b0);
    tim_ws_ul_slot_start = 1'b1;
    tim_ws_ul_abs_slot   = ABS_SLOT_W'(slot);
    tim_all_realign      = realign;
    @(negedge clk);
    tim_ws_ul_slot_start = 1'b0;
    tim_all_realign      = 1'b0;
    last_start_cycle     = model_cycle;
  endtask

  task automatic soft_reset_for(int unsigned cycles);
    ctl_all_soft_reset = 1'b1;
    repeat (cycles) @(negedge clk);
    ctl_all_soft_reset = 1'b0;
  endtask

  task automatic wait_cycle(longint when);
    while (model_cycle < when - 1) @(negedge clk);
  endtask

  // The drain queue empties first, so the beat is taken in the cycle of the pulse
  task automatic beat_with_realign(int unsigned slot, int unsigned subband, int unsigned word, int expect_taken);
    repeat (4) @(negedge clk);
    tim_all_realign = 1'b1;
    drive_beat(slot, subband, word);
    @(negedge clk);
    tim_all_realign     = 1'b0;
    mac_cov_drain_valid = 1'b0;
    if (model_last_take_cycle != model_cycle) begin
      $error("beat of slot %0d not taken with the realignment", slot);
      errors++;
    end
    check_intent(expect_taken, slot);
  endtask

  task automatic check_no_bank(int expected);
    if (no_bank_alarms != expected || model_no_bank != expected) begin
      $error("no_bank alarms %0d, model %0d, expected %0d", no_bank_alarms, model_no_bank, expected);
      errors++;
    end
  endtask

  task automatic wait_guard();
    repeat (GUARD + 8) @(negedge clk);
  endtask

  // With no other occasion closed, the offer comes exactly with the guard
  task automatic wait_guard_checked();
    int offered_at;
    offered_at = -1;
    for (int wait_cycles = 1; wait_cycles <= GUARD + 8; wait_cycles++) begin
      if (cov_seq_occ_valid && offered_at < 0) offered_at = wait_cycles;
      @(negedge clk);
    end
    if (offered_at != GUARD + 1) begin
      $error("occasion offered %0d cycles after the slot start, expected %0d", offered_at, GUARD + 1);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCER SIDE
  // ---------------------------------------------------------------------------
  task automatic take_occasion(int unsigned slot, output logic bank, output cm_epoch_cfg_t cfg);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (!cov_seq_occ_valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 10000) begin
        $error("no occasion offered, expected slot %0d", slot);
        errors++;
        return;
      end
    end
    if (cov_seq_occ_abs_slot != ABS_SLOT_W'(slot)) begin
      $error("offered slot %0d, expected %0d", cov_seq_occ_abs_slot, slot);
      errors++;
    end
    bank = cov_seq_occ_bank;
    cfg = cov_seq_occ_cfg;
    last_taken_cold = cov_seq_occ_cold;
    if (cov_seq_occ_cold) marked_offers++;
    seq_cov_occ_take = 1'b1;
    @(negedge clk);
    seq_cov_occ_take = 1'b0;
    @(negedge clk);
  endtask

  task automatic start_pass(logic bank, int unsigned subband, int unsigned k, bit release_bank);
    seq_cov_avg_start   = 1'b1;
    seq_cov_avg_bank    = bank;
    seq_cov_avg_subband = SUBBAND_W'(subband);
    seq_cov_avg_k       = 4'(k);
    seq_cov_avg_release = release_bank;
    @(negedge clk);
    seq_cov_avg_start = 1'b0;
  endtask

  task automatic finish_pass(int unsigned slot, int unsigned subband, int unsigned k);
    longint trace;
    bit     restart;
    int     wait_cycles;
    wait_cycles = 0;
    while (!cov_seq_avg_done) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 1000) begin
        $error("averaging pass did not finish");
        errors++;
        return;
      end
    end
    restart = !avg_valid_model[subband];
    trace   = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int part = 0; part < 2; part++) begin
        longint acc;
        acc = acc_model[slot%RING][subband][e][part];
        avg_model[subband][e][part] = restart ? acc : average(avg_model[subband][e][part], acc, k);
      end
      if (diagonal[e]) trace += avg_model[subband][e][0];
    end
    avg_valid_model[subband] = 1'b1;
    checks++;
    if (cov_seq_avg_restart != restart) begin
      $error("slot %0d subband %0d: restart flag %0b, expected %0b", slot, subband, cov_seq_avg_restart, restart);
      errors++;
    end
    if (cov_seq_trace != 55'(trace)) begin
      $error("slot %0d subband %0d: trace %0d, expected %0d", slot, subband, cov_seq_trace, trace);
      errors++;
    end
    @(negedge clk);
  endtask

  task automatic check_avg(int unsigned subband);
    int mismatches;
    mismatches = 0;
    for (int unsigned word = 0; word < WORDS; word++) begin
      nrm_cov_rd_valid   = 1'b1;
      nrm_cov_rd_subband = SUBBAND_W'(subband);
      nrm_cov_rd_word    = 8'(word);
      @(negedge clk);
      nrm_cov_rd_valid = 1'b0;
      @(negedge clk);
      for (int unsigned lane = 0; lane < 2 * LANES; lane++) begin
        int unsigned e;
        logic [MAC_ACC_W-1:0] re;
        logic [MAC_ACC_W-1:0] im;
        e = word * LANES + lane;
        if (e < ENTRIES) begin
          re = MAC_ACC_W'(avg_model[subband][e][0]);
          im = MAC_ACC_W'(avg_model[subband][e][1]);
          if (cov_nrm_rd_data[lane] != {im, re}) begin
            if (mismatches < 5) begin
              $error("AVG subband %0d entry %0d: %h, expected %h", subband, e, cov_nrm_rd_data[lane], {im, re});
            end
            mismatches++;
          end
        end
      end
    end
    checks++;
    errors += mismatches;
  endtask

  // One whole occasion: take it, run its passes, read every AVG back
  task automatic run_jobs(int unsigned slot, int unsigned expect_k, int unsigned expect_subbands);
    logic          bank;
    cm_epoch_cfg_t cfg;
    cm_epoch_cfg_t epoch;
    take_occasion(slot, bank, cfg);
    if (cfg.k_forget != 4'(expect_k) || cfg.n_subband != 3'(expect_subbands)) begin
      $error("slot %0d: captured k %0d and subbands %0d, expected %0d and %0d", slot, cfg.k_forget, cfg.n_subband,
             expect_k, expect_subbands);
      errors++;
    end
    // the current epoch alone has k = 2, and the tracking fields travel with the rest
    epoch = (cfg.k_forget == tim_all_ul_epoch_cur.cfg.k_forget) ? tim_all_ul_epoch_cur.cfg :
        tim_all_ul_epoch_next.cfg;
    if ({cfg.track_en, cfg.warm_sweeps, cfg.refresh, cfg.capture_thr, cfg.restart} !==
        {epoch.track_en, epoch.warm_sweeps, epoch.refresh, epoch.capture_thr, epoch.restart}) begin
      $error("slot %0d: captured tracking fields differ from the epoch", slot);
      errors++;
    end
    for (int unsigned s = 0; s < expect_subbands; s++) begin
      start_pass(bank, s, cfg.k_forget, s == expect_subbands - 1);
      finish_pass(slot, s, cfg.k_forget);
      check_avg(s);
    end
  endtask

  task automatic expect_mark(int unsigned slot, bit expected);
    if (last_taken_cold !== expected) begin
      $error("slot %0d taken with skip mark %0b, expected %0b", slot, last_taken_cold, expected);
      errors++;
    end
  endtask

  // With the occasions of the old count abandoned, nothing is offered for a guard and more
  task automatic expect_no_offer();
    int offers;
    offers = 0;
    repeat (GUARD + OFFER_LATENCY + 16) begin
      if (cov_seq_occ_valid) offers++;
      @(negedge clk);
    end
    if (offers != 0) begin
      $error("occasion of slot %0d offered after the antenna count change", cov_seq_occ_abs_slot);
      errors++;
    end
  endtask

  task automatic sounding(int unsigned slot, int unsigned symbols, int unsigned subbands, int expect_taken);
    for (int unsigned symbol = 0; symbol < symbols; symbol++) begin
      for (int unsigned s = 0; s < subbands; s++) send_run(slot, s, expect_taken, 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    logic          bank;
    cm_epoch_cfg_t cfg;
    int            late_drops;  // beats of closed slots sent by the cases
    errors = 0;
    late_drops = 0;
    checks = 0;
    no_bank_alarms = 0;
    marked_offers = 0;
    build_diagonal();
    for (int s = 0; s < N_SUB; s++) avg_valid_model[s] = 1'b0;
    for (int slot = 0; slot < RING; slot++) clear_slot(slot);

    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl_all_enable = 1'b1;
    ctl_all_soft_reset = 1'b0;
    ctl_all_static = '0;
    ctl_all_static.ant64 = 1'b1;
    tim_all_ul_epoch_cur = '0;
    tim_all_ul_epoch_cur.cfg = '{
        n_beam: 5'd16,
        n_subband: 3'd4,
        sweeps: 4'd8,
        k_forget: 4'd2,
        d_delay: 3'd2,
        out_shift: 3'd0,
        dl_shift: 3'd0,
        track_en: 1'b0,
        warm_sweeps: 2'd1,
        refresh: 9'd256,
        capture_thr: 8'd224,
        restart: 1'b0
    };
    tim_all_ul_epoch_next = tim_all_ul_epoch_cur;
    tim_all_ul_epoch_next.first_slot = 16'd100;
    tim_all_ul_epoch_next.cfg.k_forget = 4'd4;
    tim_all_ul_epoch_next.cfg.n_subband = 3'd2;
    tim_all_ul_epoch_next.cfg.track_en = 1'b1;
    tim_all_ul_epoch_next.cfg.warm_sweeps = 2'd3;
    tim_all_ul_epoch_next.cfg.refresh = 9'd17;
    tim_all_ul_epoch_next.cfg.capture_thr = 8'hAB;
    tim_all_ul_epoch_next.cfg.restart = 1'b1;
    tim_ws_ul_slot_start = 1'b0;
    tim_ws_ul_abs_slot = '0;
    tim_all_realign = 1'b0;
    mac_cov_drain_valid = 1'b0;
    mac_cov_drain_subband = '0;
    mac_cov_drain_abs_slot = '0;
    mac_cov_drain_entry_base = '0;
    mac_cov_drain_entry = '0;
    seq_cov_occ_take = 1'b0;
    seq_cov_avg_start = 1'b0;
    seq_cov_avg_bank = 1'b0;
    seq_cov_avg_subband = '0;
    seq_cov_avg_k = '0;
    seq_cov_avg_release = 1'b0;
    nrm_cov_rd_valid = 1'b0;
    nrm_cov_rd_subband = '0;
    nrm_cov_rd_word = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // First occasion, closed by the guard after the slot start; every AVG starts invalid
    $display("case first_occasion");
    clear_slot(10);
    sounding(10, 2, 4, 1'b1);
    slot_start(11);
    wait_guard_checked();
    run_jobs(10, 2, 4);

    // Two closed occasions, the second closed by a newer beat, then one skipped for want of a bank
    $display("case two_closed_and_skip");
    clear_slot(11);
    clear_slot(12);
    sounding(11, 1, 4, 1'b1);
    sounding(12, 2, 4, 1'b1);
    slot_start(13);
    wait_guard();
    sounding(14, 1, 2, 1'b0);
    run_jobs(11, 2, 4);
    run_jobs(12, 2, 4);
    if (no_bank_alarms != 1) begin
      $error("no_bank alarms %0d, expected 1", no_bank_alarms);
      errors++;
    end

    // Next epoch: k = 4 on two subbands, then a soft reset inside the pass of subband 1
    $display("case epoch_and_soft_reset");
    clear_slot(100);
    sounding(100, 1, 3, 1'b1);
    slot_start(101);
    wait_guard_checked();
    run_jobs(100, 4, 2);
    expect_mark(100, 1'b1);
    clear_slot(102);
    sounding(102, 1, 2, 1'b1);
    slot_start(103);
    wait_guard_checked();
    take_occasion(102, bank, cfg);
    expect_mark(102, 1'b0);
    start_pass(bank, 0, cfg.k_forget, 1'b0);
    finish_pass(102, 0, cfg.k_forget);
    check_avg(0);
    start_pass(bank, 1, cfg.k_forget, 1'b1);
    repeat (WORDS / 2) @(negedge clk);
    ctl_all_soft_reset = 1'b1;
    avg_valid_model[1] = 1'b0;
    repeat (3) @(negedge clk);
    if (!cov_ctl_quiet) begin
      $error("not quiet in soft reset");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
    @(negedge clk);
    if (cov_seq_occ_valid) begin
      $error("occasion offered after soft reset");
      errors++;
    end
    clear_slot(104);
    sounding(104, 1, 2, 1'b1);
    slot_start(105);
    wait_guard_checked();
    run_jobs(104, 4, 2);

    // k = 0 replaces the average
    $display("case k_zero");
    tim_all_ul_epoch_next.cfg.k_forget = 4'd0;
    clear_slot(106);
    sounding(106, 1, 2, 1'b1);
    slot_start(107);
    wait_guard_checked();
    run_jobs(106, 0, 2);

    // An antenna count change invalidates every AVG
    $display("case antenna_count_change");
    tim_all_ul_epoch_next.cfg.k_forget = 4'd3;
    ctl_all_enable = 1'b0;
    @(negedge clk);
    ctl_all_static.ant64 = 1'b0;
    @(negedge clk);
    ctl_all_enable = 1'b1;
    if (N_ANT == 64) for (int s = 0; s < N_SUB; s++) avg_valid_model[s] = 1'b0;
    clear_slot(108);
    sounding(108, 1, 2, 1'b1);
    slot_start(109);
    wait_guard_checked();
    run_jobs(108, 3, 2);

    // A realignment abandons the open occasion, and its later beats are dropped
    $display("case realign");
    clear_slot(110);
    clear_slot(111);
    sounding(110, 1, 1, 1'b1);
    tim_all_realign = 1'b1;
    @(negedge clk);
    tim_all_realign = 1'b0;
    sounding(110, 1, 1, 1'b0);
    sounding(111, 1, 2, 1'b1);
    slot_start(112);
    wait_guard_checked();
    run_jobs(111, 3, 2);

    // Back-to-back beats of one parity stall the drain for a cycle and lose nothing
    $display("case same_parity");
    clear_slot(113);
    for (int unsigned s = 0; s < 2; s++) send_run(113, s, 1'b1, 1'b0, 1'b1);
    slot_start(114);
    wait_guard_checked();
    run_jobs(113, 3, 2);

    // Drains into the open bank while the passes read the closed one
    $display("case drain_during_jobs");
    clear_slot(115);
    clear_slot(116);
    sounding(115, 2, 2, 1'b1);
    slot_start(116);
    wait_guard_checked();
    fork
      run_jobs(115, 3, 2);
      sounding(116, 3, 2, 1'b1);
    join
    slot_start(117);
    wait_guard_checked();
    run_jobs(116, 3, 2);

    // A soft reset in mid-drain drops the occasion, and later beats of its slot are dropped too
    $display("case soft_reset_in_drain");
    clear_slot(118);
    clear_slot(119);
    fork
      sounding(118, 2, 2, ANY);
      begin
        repeat (WORDS + 3) @(negedge clk);
        ctl_all_soft_reset = 1'b1;
        repeat (3) @(negedge clk);
        ctl_all_soft_reset = 1'b0;
      end
    join
    sounding(119, 1, 2, 1'b1);
    slot_start(120);
    wait_guard_checked();
    run_jobs(119, 3, 2);

    // A beat in the last cycle of the guard joins the closed occasion, later beats of its slot are dropped
    $display("case late_beat_closed");
    slot_start(121);
    sounding(121, 1, 2, 1'b1);
    slot_start(122);
    send_beat_at(last_start_cycle + GUARD, 121, 0, 1, 1'b1);
    send_beat_at(last_start_cycle + GUARD + 1, 121, 0, 2, 1'b0);
    send_run(121, 1, 1'b0, 1'b0);
    late_drops += 1 + WORDS;
    run_jobs(121, 3, 2);

    // Late beats of a slot that never had an occasion, with both banks closed, open nothing and raise nothing
    $display("case late_beat_no_occasion");
    slot_start(123);
    sounding(123, 1, 2, 1'b1);
    slot_start(124);
    sounding(124, 1, 2, 1'b1);

    // The slot timing never starts three slots inside one guard
    wait_cycle(last_start_cycle + GUARD + 1);
    slot_start(125);
    wait_guard();
    slot_start(126);
    wait_cycle(last_start_cycle + GUARD + 1);
    send_run(125, 0, 1'b0, 1'b0);
    send_run(124, 1, 1'b0, 1'b0);
    late_drops += 2 * WORDS;
    check_no_bank(1);
    run_jobs(123, 3, 2);
    run_jobs(124, 3, 2);

    // A beat of an older slot in the last cycle of the guard opens an occasion that closes in the next cycle
    $display("case opened_in_last_cycle");
    slot_start(127);
    send_beat_at(last_start_cycle + GUARD, 126, 0, 0, 1'b1);
    send_beat_at(last_start_cycle + GUARD + 1, 126, 0, 1, 1'b0);
    late_drops += 1;
    run_jobs(126, 3, 2);

    // The soft reset keeps the newest slot, so the rest of the interrupted slot is dropped before and after the guard
    $display("case soft_reset_before_guard");
    sounding(127, 1, 1, 1'b1);
    soft_reset_for(3);
    send_run(127, 1, 1'b0, 1'b0);
    slot_start(128);
    send_beat_at(last_start_cycle + GUARD + 1, 127, 0, 3, 1'b0);
    late_drops += 1;
    repeat (OFFER_LATENCY + 2) @(negedge clk);

    // The guard counts through a soft reset, then a newer slot opens as usual
    $display("case soft_reset_in_guard");
    slot_start(129);
    wait_cycle(last_start_cycle + 5);
    soft_reset_for(4);
    send_beat_at(last_start_cycle + GUARD + 1, 128, 0, 0, 1'b0);
    late_drops += 1;
    sounding(129, 1, 2, 1'b1);
    slot_start(130);
    wait_guard_checked();
    run_jobs(129, 3, 2);

    // A disable inside the guard forgets it with the closed slots, and slot numbers restart from 0
    $display("case disable_in_guard");
    sounding(130, 1, 2, 1'b1);
    slot_start(131);
    wait_guard_checked();
    run_jobs(130, 3, 2);
    slot_start(132);
    wait_cycle(last_start_cycle + 5);
    ctl_all_enable = 1'b0;
    repeat (4) @(negedge clk);
    ctl_all_enable = 1'b1;
    wait_cycle(last_start_cycle + GUARD + 4);
    slot_start(0);
    send_run(0, 0, 1'b1, 1'b0);
    wait_cycle(last_start_cycle + GUARD + 2);
    send_run(0, 1, 1'b1, 1'b0);
    slot_start(1);
    wait_guard_checked();
    run_jobs(0, 2, 4);
    sounding(1, 1, 1, 1'b1);
    slot_start(2);
    send_beat_at(last_start_cycle + GUARD + 1, 1, 0, 5, 1'b0);
    late_drops += 1;
    wait_guard();
    run_jobs(1, 2, 4);

    // A slot start in the cycle where the previous guard ends still closes the slots before it
    $display("case start_at_guard_end");
    slot_start(3);
    wait_cycle(last_start_cycle + GUARD);
    slot_start(4);
    send_beat_at(last_start_cycle + 1, 2, 0, 0, 1'b0);
    late_drops += 1;
    send_beat_at(last_start_cycle + 2, 3, 0, 0, 1'b1);
    wait_guard();
    run_jobs(3, 2, 4);

    // An early frame pulse starts a slot inside the guard, and both guards close on time
    $display("case start_inside_guard");
    slot_start(5);
    wait_guard();
    sounding(5, 1, 1, 1'b1);
    slot_start(6);
    wait_cycle(last_start_cycle + 10);
    slot_start(7, 1'b1);
    send_beat_at(last_start_cycle - 10 + GUARD + 1, 5, 0, 0, 1'b0);
    send_beat_at(last_start_cycle - 10 + GUARD + 2, 6, 0, 0, 1'b1);
    send_beat_at(last_start_cycle + GUARD + 1, 6, 0, 1, 1'b0);
    late_drops += 2;
    wait_guard();
    run_jobs(6, 2, 4);

    // Beats in the cycle of a realignment: the abandoned slot drops, a newer slot opens in the other bank
    $display("case beat_with_realign");
    sounding(7, 1, 1, 1'b1);
    beat_with_realign(7, 1, 0, 1'b0);
    sounding(8, 1, 1, 1'b1);
    beat_with_realign(9, 1, WORDS - 1, 1'b1);
    sounding(9, 1, 2, 1'b1);
    send_run(8, 0, 1'b0, 1'b0);
    slot_start(10);
    wait_guard_checked();
    run_jobs(9, 2, 4);

    // The closed slots compare modulo 2^16 across the wrap of the absolute slot
    $display("case slot_wrap");
    ctl_all_enable = 1'b0;
    repeat (2) @(negedge clk);
    ctl_all_enable = 1'b1;
    @(negedge clk);
    slot_start(16'hffff);
    sounding(16'hffff, 1, 2, 1'b1);
    slot_start(0);
    send_beat_at(last_start_cycle + GUARD, 16'hffff, 1, 3, 1'b1);
    send_beat_at(last_start_cycle + GUARD + 1, 16'hffff, 1, 4, 1'b0);
    late_drops += 1;
    sounding(0, 1, 1, 1'b1);
    run_jobs(16'hffff, 2, 4);
    slot_start(1);
    wait_guard_checked();
    run_jobs(0, 2, 4);

    // A change in the start cycle of a pass turns that pass into a replace
    $display("case antenna_count_change_at_start");
    clear_slot(1);
    sounding(1, 1, 2, 1'b1);
    slot_start(2);
    wait_guard_checked();
    take_occasion(1, bank, cfg);
    ctl_all_enable = 1'b0;
    @(negedge clk);
    ctl_all_static.ant64 = 1'b1;
    if (N_ANT == 64) for (int s = 0; s < N_SUB; s++) avg_valid_model[s] = 1'b0;
    start_pass(bank, 0, cfg.k_forget, 1'b0);
    finish_pass(1, 0, cfg.k_forget);
    check_avg(0);
    ctl_all_enable = 1'b1;
    start_pass(bank, 1, cfg.k_forget, 1'b1);
    finish_pass(1, 1, cfg.k_forget);
    check_avg(1);

    // The change in its start cycle leaves the flag of subband 0 clear after the pass as well
    if (N_ANT == 64) avg_valid_model[0] = 1'b0;

    // Two skips leave one mark, which goes to the next occasion opened and to no other
    $display("case skip_mark");
    clear_slot(3);
    clear_slot(4);
    sounding(3, 1, 2, 1'b1);
    sounding(4, 1, 2, 1'b1);
    slot_start(5);
    wait_guard();
    sounding(5, 1, 1, 1'b0);
    sounding(6, 1, 1, 1'b0);
    run_jobs(3, 2, 4);
    expect_mark(3, 1'b0);
    run_jobs(4, 2, 4);
    expect_mark(4, 1'b0);
    clear_slot(7);
    sounding(7, 1, 2, 1'b1);
    slot_start(8);
    wait_guard_checked();
    run_jobs(7, 2, 4);
    expect_mark(7, 1'b1);
    clear_slot(8);
    sounding(8, 1, 2, 1'b1);
    slot_start(9);
    wait_guard_checked();
    run_jobs(8, 2, 4);
    expect_mark(8, 1'b0);

    // A soft reset after a skip drops the pending mark
    $display("case skip_mark_soft_reset");
    clear_slot(10);
    clear_slot(11);
    sounding(10, 1, 2, 1'b1);
    sounding(11, 1, 2, 1'b1);
    slot_start(12);
    wait_guard();
    sounding(12, 1, 1, 1'b0);
    soft_reset_for(3);
    clear_slot(13);
    sounding(13, 1, 2, 1'b1);
    slot_start(14);
    wait_guard_checked();
    run_jobs(13, 2, 4);
    expect_mark(13, 1'b0);

    // A realignment abandons the marked occasion and its mark with it
    $display("case mark_lost_with_realign");
    clear_slot(14);
    clear_slot(15);
    sounding(14, 1, 2, 1'b1);
    sounding(15, 1, 2, 1'b1);
    slot_start(16);
    wait_guard();
    sounding(16, 1, 1, 1'b0);
    run_jobs(14, 2, 4);
    expect_mark(14, 1'b0);
    sounding(17, 1, 1, 1'b1);
    tim_all_realign = 1'b1;
    @(negedge clk);
    tim_all_realign = 1'b0;
    clear_slot(18);
    sounding(18, 1, 2, 1'b1);
    run_jobs(15, 2, 4);
    expect_mark(15, 1'b0);
    slot_start(19);
    wait_guard_checked();
    run_jobs(18, 2, 4);
    expect_mark(18, 1'b0);

    // An antenna count change right after the last beats abandons a closed and an open occasion with the beats
    // still in the drain pipeline. UL16 ignores the setting and decomposes both.
    $display("case antenna_change_abandons");
    clear_slot(20);
    clear_slot(21);
    sounding(20, 1, 2, 1'b1);
    sounding(21, 1, 1, 1'b1);
    ctl_all_enable = 1'b0;
    ctl_all_static.ant64 = 1'b0;
    @(negedge clk);
    ctl_all_enable = 1'b1;
    if (N_ANT == 64) begin
      for (int s = 0; s < N_SUB; s++) avg_valid_model[s] = 1'b0;
      expect_no_offer();
    end else begin
      run_jobs(20, 2, 4);
    end
    clear_slot(22);
    sounding(22, 1, 2, 1'b1);
    if (N_ANT != 64) run_jobs(21, 2, 4);
    slot_start(23);
    wait_guard_checked();
    run_jobs(22, 2, 4);

    // A change between the passes of a taken occasion lets it finish and abandons the closed one behind it
    $display("case antenna_change_keeps_taken");
    clear_slot(24);
    clear_slot(25);
    sounding(24, 1, 2, 1'b1);
    sounding(25, 1, 2, 1'b1);
    slot_start(26);
    wait_guard();
    take_occasion(24, bank, cfg);
    start_pass(bank, 0, cfg.k_forget, 1'b0);
    finish_pass(24, 0, cfg.k_forget);
    check_avg(0);
    ctl_all_enable = 1'b0;
    ctl_all_static.ant64 = 1'b1;
    @(negedge clk);
    ctl_all_enable = 1'b1;
    if (N_ANT == 64) for (int s = 0; s < N_SUB; s++) avg_valid_model[s] = 1'b0;
    start_pass(bank, 1, cfg.k_forget, 1'b1);
    finish_pass(24, 1, cfg.k_forget);
    check_avg(1);
    if (N_ANT == 64) expect_no_offer();
    else run_jobs(25, 2, 4);

    // A disable flushes like a soft reset in the same cycle. In mid-pass it abandons the taken occasion, the
    // closed one behind it and the pass. Nothing is accumulated or offered while disabled, an antenna count
    // change then finds nothing left, and after the enable a slot numbered below the newest one before the
    // disable opens an occasion.
    $display("case disable_flush");
    clear_slot(30);
    clear_slot(31);
    sounding(30, 1, 2, 1'b1);
    sounding(31, 1, 2, 1'b1);
    slot_start(32);
    wait_guard();
    take_occasion(30, bank, cfg);
    start_pass(bank, 0, cfg.k_forget, 1'b0);
    repeat (WORDS / 2) @(negedge clk);
    ctl_all_enable = 1'b0;
    soft_reset_for(4);
    avg_valid_model[0] = 1'b0;
    sounding(33, 1, 1, 1'b0);
    ctl_all_static.ant64 = 1'b0;
    @(negedge clk);
    if (N_ANT == 64) for (int s = 0; s < N_SUB; s++) avg_valid_model[s] = 1'b0;
    expect_no_offer();
    ctl_all_enable = 1'b1;
    @(negedge clk);
    clear_slot(0);
    sounding(0, 1, 2, 1'b1);
    slot_start(1);
    wait_guard_checked();
    run_jobs(0, 2, 4);

    checks++;
    if (marked_offers != 2) begin
      $error("%0d occasions taken with a skip mark, expected 2", marked_offers);
      errors++;
    end

    $display("late beats dropped %0d, expected %0d", model_late_drops, late_drops);
    checks++;
    if (model_late_drops != late_drops) begin
      $error("late beats dropped %0d, expected %0d", model_late_drops, late_drops);
      errors++;
    end

    repeat (10) @(negedge clk);
    check_no_bank(5);
    $display("AVG valid clears: %0d of every subband, %0d of one, %0d antenna count changes", clears_all,
             clears_single, ant64_changes);
    checks++;
    if (ant64_changes != 5 || clears_all != ((N_ANT == 64) ? 5 : 0) || clears_single == 0) begin
      $error("AVG valid clears not all seen");
      errors++;
    end
    if (errors != 0) $display("TEST FAILED tb_cov_store errors=%0d", errors);
    if (errors != 0) $fatal(1, "tb_cov_store FAILED: %0d errors in %0d checks", errors, checks);
    $display("tb_cov_store PASSED: %0d checks, N_ANT %0d", checks, N_ANT);
    if (checks == 0) $fatal(1, "tb_cov_store checked nothing");
    $display("TEST PASSED tb_cov_store checks=%0d", checks);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "tb_cov_store timed out");
  end

endmodule
