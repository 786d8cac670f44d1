// Assertions for cm_cov_store, bound into every instance.
module cm_cov_store_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT       = 64,
    parameter int unsigned N_SUB       = SUBBAND_MAX,
    parameter int unsigned WORDS       = 130,
    parameter int unsigned CLOSE_GUARD = 2048
) (
    input logic        clk,
    input logic        rst_n,
    input logic        drain_issue,
    input logic [10:0] drain_issue_tag,
    input logic        drain_valid_s3,
    input logic [10:0] drain_tag_s3,
    input logic        pass_issue,
    input logic        pass_bank,
    input logic [ 7:0] pass_word,
    input logic        avg_write_valid,
    input logic [ 7:0] avg_write_word,
    input logic        nrm_cov_rd_valid,
    input logic        queue_valid        [2],
    input logic [10:0] queue_tag          [2],
    input logic        mac_cov_drain_valid,
    input logic        cov_mac_drain_ready,
    input logic        seq_cov_avg_start,
    input logic        seq_cov_occ_take,
    input logic        cov_seq_occ_valid,
    input logic        cov_seq_occ_bank,
    input logic        cov_seq_occ_cold,
    input logic        cov_seq_avg_done,
    input logic [ 1:0] bank_busy,               // taken by the sequencer
    input logic [ 1:0] bank_accumulating,       // open, or closed and not yet taken
    input logic [ 1:0] bank_write,              // a drain write enabled on either RAM of the bank
    input logic        no_bank_alarm,

    // occasions and closed slots
    input logic                  ctl_all_enable,
    input logic                  active,
    input logic                  tim_ws_ul_slot_start,
    input logic [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    input logic [ABS_SLOT_W-1:0] mac_cov_drain_abs_slot,
    input logic                  beat_take,
    input logic                  beat_push,
    input logic                  newest_valid,
    input logic [ABS_SLOT_W-1:0] newest_slot,
    input logic                  open_valid,
    input logic                  open_bank,
    input logic [ABS_SLOT_W-1:0] open_slot,
    input logic [           1:0] guard_active,
    input logic [           1:0] guard_expire,

    input logic                   ctl_all_soft_reset,
    input cm_static_cfg_t         ctl_all_static,
    input logic [  SUBBAND_W-1:0] seq_cov_avg_subband,
    input logic [SUBBAND_MAX-1:0] cov_seq_avg_clear
);

  localparam int unsigned WATCH_W = $clog2(CLOSE_GUARD + 2);

  // Own guard count for each slot start. An early frame pulse can start a slot inside the guard of the one
  // before, so two watch entries run side by side and neither restarts the other.
  localparam int unsigned WATCHES = 2;

  logic [   WATCHES-1:0] watch_active;
  logic [   WATCH_W-1:0] watch_count  [WATCHES];
  logic [ABS_SLOT_W-1:0] watch_slot   [WATCHES];
  logic [   WATCHES-1:0] watch_free;
  logic [   WATCHES-1:0] watch_close;
  logic                  watch_take;  // entry for the next slot start
  logic                  closed_valid;
  logic [ABS_SLOT_W-1:0] closed_slot;  // every slot before it is closed
  logic                  beat_closed;

  // An entry in its last cycle has made its close and its open check, so a slot start may take it
  always_comb begin
    for (int unsigned w = 0; w < WATCHES; w++) begin
      watch_free[w]  = !watch_active[w] || (watch_count[w] == '0);
      watch_close[w] = watch_active[w] && (watch_count[w] == WATCH_W'(2));
    end
    watch_take = !watch_free[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_active <= '0;
      for (int unsigned w = 0; w < WATCHES; w++) begin
        watch_count[w] <= '0;
        watch_slot[w]  <= '0;
      end
      closed_valid <= 1'b0;
      closed_slot  <= '0;
    end else if (!ctl_all_enable) begin
      watch_active <= '0;
      closed_valid <= 1'b0;
    end else begin
      for (int unsigned w = 0; w < WATCHES; w++) begin
        if (watch_close[w]) begin
          closed_valid <= 1'b1;
          closed_slot  <= watch_slot[w];
        end
        if (watch_active[w]) begin
          if (watch_count[w] == '0) watch_active[w] <= 1'b0;
          else watch_count[w] <= watch_count[w] - 1'b1;
        end
      end
      if (tim_ws_ul_slot_start) begin
        watch_active[watch_take] <= 1'b1;
        watch_count[watch_take]  <= WATCH_W'(CLOSE_GUARD + 1);
        watch_slot[watch_take]   <= tim_ws_ul_abs_slot;
      end
    end
  end

  assign beat_closed = beat_take && closed_valid && slot_before(mac_cov_drain_abs_slot, closed_slot);

  // Parity of the drain words at issue and write-back, taken from the tags
  logic [7:0] drain_issue_word;
  logic [7:0] drain_write_word;
  logic       drain_issue_bank;
  logic       drain_write_bank;

  assign drain_issue_word = drain_issue_tag[7:0];
  assign drain_write_word = drain_tag_s3[7:0];
  assign drain_issue_bank = drain_issue_tag[10];
  assign drain_write_bank = drain_tag_s3[10];

  // WORD RANGE
  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> !$isunknown(drain_issue_tag));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s3 |-> !$isunknown(drain_tag_s3));

  a_drain_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> 32'(drain_issue_word) < WORDS);

  a_drain_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s3 |-> 32'(drain_write_word) < WORDS);

  a_pass_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue |-> 32'(pass_word) < WORDS);

  a_pass_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) avg_write_valid |-> 32'(avg_write_word) < WORDS);

  // ONE ACCESS PER RAM AND CYCLE
  a_drain_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_issue && drain_valid_s3 && drain_issue_bank == drain_write_bank
      |-> drain_issue_word[0] != drain_write_word[0]);

  a_pass_other_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue && drain_issue |-> pass_bank != drain_issue_bank);

  // The queue head keeps its RAM address even when a kill stops its read
  a_pass_other_bank_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue && queue_valid[0] |-> pass_bank != queue_tag[0][10]);

  a_pass_other_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue && drain_valid_s3 |-> pass_bank != drain_write_bank);

  a_avg_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_issue && avg_write_valid |-> pass_word[0] != avg_write_word[0]);

  a_normalizer_alone :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_cov_rd_valid |-> !pass_issue && !avg_write_valid);

  // BANK LIFETIME
  // A pass reads only a bank that the sequencer holds, so no new occasion can take it and clear its written
  // flags under the pass. Drain reads and write-backs go only to the bank of an occasion still accumulating.
  a_pass_bank_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue |-> bank_busy[pass_bank]);

  a_drain_read_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> bank_accumulating[drain_issue_bank]);

  a_drain_write_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s3 |-> bank_accumulating[drain_write_bank]);

  a_skip_only_without_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) no_bank_alarm |-> $past(
      (bank_busy | bank_accumulating) == 2'b11
  ));

  // QUEUE AND HANDSHAKES
  a_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid[1] |-> queue_valid[0]);

  a_drain_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cov_mac_drain_ready));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cov_occ_take |-> cov_seq_occ_valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cov_avg_start |-> !pass_issue);

  a_done_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) cov_seq_avg_done |-> !pass_issue);

  // AVG VALID CLEARS
  // The averaging pass of a subband is open from the cycle after its start up to the cycle before its
  // done. A soft reset in that window clears the subband's flag, and so does an ANT64 change on a
  // 64-antenna build for every subband. ANT64 resets to 1, so the first cycle after reset is no change.
  logic [SUBBAND_MAX-1:0] pass_started;
  logic [SUBBAND_MAX-1:0] pass_open;
  logic                   ant64_last;
  logic                   ant64_moved;
  logic [SUBBAND_MAX-1:0] clear_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_started <= '0;
      ant64_last   <= 1'b1;
    end else begin
      ant64_last <= ctl_all_static.ant64;
      if (ctl_all_soft_reset) pass_started <= '0;
      else if (seq_cov_avg_start) pass_started <= SUBBAND_MAX'(1) << seq_cov_avg_subband;
      else if (cov_seq_avg_done) pass_started <= '0;
    end
  end

  assign pass_open = cov_seq_avg_done ? '0 : pass_started;

  assign ant64_moved = (N_ANT == 64) && (ctl_all_static.ant64 != ant64_last);

  always_comb begin
    for (int unsigned s = 0; s < SUBBAND_MAX; s++) begin
      clear_expected[s] = (s < N_SUB) && (ant64_moved || (ctl_all_soft_reset && pass_open[s]));
    end
  end

  for (genvar s = 0; s < SUBBAND_MAX; s++) begin : g_avg_clear
    a_avg_clear_given :
    assert property (@(posedge clk) disable iff (!rst_n) clear_expected[s] |-> cov_seq_avg_clear[s])
    else $error("AVG valid clear of subband %0d missing", s);

    a_avg_clear_caused :
    assert property (@(posedge clk) disable iff (!rst_n) cov_seq_avg_clear[s] |-> clear_expected[s])
    else $error("AVG valid clear of subband %0d without a soft reset in its pass or an ANT64 change", s);
  end

  a_one_pass_open :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cov_avg_start |-> pass_open == '0)
  else $error("averaging pass started while another is open");

  // ANTENNA COUNT CHANGE
  // The open occasion and the closed ones not yet taken are gone in the next cycle with every beat of theirs,
  // and no drain write or offer happens in the cycle of the change. A taken bank stays taken.
  a_ant64_abandon :
  assert property (@(posedge clk) disable iff (!rst_n)
    ant64_moved |=> bank_accumulating == '0 && !open_valid && !queue_valid[0] && !drain_valid_s3)
  else $error("occasion or drain beat left after an ANT64 change");

  a_ant64_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) ant64_moved |-> bank_write == '0)
  else $error("drain write in the cycle of an ANT64 change");

  a_ant64_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) ant64_moved |-> !cov_seq_occ_valid)
  else $error("occasion offered in the cycle of an ANT64 change");

  a_ant64_keeps_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    ant64_moved && !ctl_all_soft_reset && !pass_issue |=> (bank_busy & $past(bank_busy)) == $past(bank_busy))
  else $error("taken occasion dropped by an ANT64 change");

  // SOFT RESET AND DISABLE
  // A soft reset, the flush of a disable included, leaves no occasion, taken or not, and no beat in flight
  a_soft_reset_abandon :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_soft_reset |=> bank_busy == '0 && bank_accumulating == '0 && !open_valid && !queue_valid[0] &&
        !drain_valid_s3 && !pass_issue)
  else $error("occasion, pass or drain beat left after a soft reset");

  a_disabled_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_all_enable |-> !beat_push);

  // SKIP MARK
  // An occasion opens when the open bank or its slot changes. The mark that a skip leaves goes to the next
  // occasion that opens, and a soft reset drops it. The alarm and the open of one beat never meet in a cycle.
  logic                  open_valid_s1;
  logic                  open_bank_s1;
  logic [ABS_SLOT_W-1:0] open_slot_s1;
  logic                  open_event;
  logic                  skip_pending;
  logic [           1:0] marked_expected;

  assign open_event = open_valid && (!open_valid_s1 || open_bank != open_bank_s1 || open_slot != open_slot_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_s1   <= 1'b0;
      open_bank_s1    <= 1'b0;
      open_slot_s1    <= '0;
      skip_pending    <= 1'b0;
      marked_expected <= '0;
    end else begin
      open_valid_s1 <= open_valid;
      open_bank_s1  <= open_bank;
      open_slot_s1  <= open_slot;
      if (open_event) marked_expected[open_bank] <= skip_pending;
      if (ctl_all_soft_reset || open_event) skip_pending <= 1'b0;
      else if (no_bank_alarm) skip_pending <= 1'b1;
    end
  end

  a_skip_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_seq_occ_valid |-> cov_seq_occ_cold == marked_expected[cov_seq_occ_bank])
  else $error("offered occasion of bank %0d has skip mark %0b, expected %0b", cov_seq_occ_bank, cov_seq_occ_cold,
              marked_expected[cov_seq_occ_bank]);

  a_open_no_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) !(open_event && no_bank_alarm));

  c_marked_offer :
  cover property (@(posedge clk) disable iff (!rst_n) cov_seq_occ_valid && cov_seq_occ_cold);

  // CLOSED SLOTS
  a_closed_slot_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) beat_closed |-> !beat_push);

  a_late_beat_no_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) beat_closed |=> !no_bank_alarm);

  for (genvar w = 0; w < WATCHES; w++) begin : g_watch
    a_open_closed_after_guard :
    assert property (@(posedge clk) disable iff (!rst_n)
      watch_active[w] && watch_count[w] == '0 |-> !(open_valid && slot_before(open_slot, watch_slot[w])));
  end

  a_watch_free :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ws_ul_slot_start |-> |watch_free);

  // A third guard would overwrite a running one. The slot timing never starts three slots inside one guard.
  a_guard_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ws_ul_slot_start |-> !(&(guard_active & ~guard_expire)));

  a_newest_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_enable && $past(ctl_all_enable) && $past(newest_valid) && newest_valid
      |-> slot_reached(newest_slot, $past(newest_slot)));

  // The newest slot is forgotten while enabled only once it is closed
  a_newest_dropped_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_enable && $past(ctl_all_enable) && $past(newest_valid) && !newest_valid
      |-> closed_valid && slot_before($past(newest_slot), closed_slot));

  c_late_beat_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) beat_closed && active);

  c_drain_stall :
  cover property (@(posedge clk) disable iff (!rst_n) mac_cov_drain_valid && !cov_mac_drain_ready);

endmodule

bind cm_cov_store cm_cov_store_chk #(
    .N_ANT      (N_ANT),
    .N_SUB      (N_SUB),
    .WORDS      (WORDS),
    .CLOSE_GUARD(CLOSE_GUARD)
) u_cm_cov_store_chk (
    .*,
    .open_slot(bank_slot[open_bank]),
    .bank_write({ram_we[1][0] || ram_we[1][1], ram_we[0][0] || ram_we[0][1]}),
    .bank_busy({bank_state[1] == BANK_BUSY, bank_state[0] == BANK_BUSY}),
    .bank_accumulating({
      bank_state[1] == BANK_OPEN || bank_state[1] == BANK_CLOSED,
      bank_state[0] == BANK_OPEN || bank_state[0] == BANK_CLOSED
    }),
    .no_bank_alarm(cov_ctl_alarm.no_bank)
);
