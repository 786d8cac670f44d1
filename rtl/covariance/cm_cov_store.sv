// Covariance accumulation banks, exponential averaging and the averaged matrix read port.
module cm_cov_store
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT       = 64,
    parameter  int unsigned N_SUB       = SUBBAND_MAX,
    parameter  int unsigned CLOSE_GUARD = 2048,
    localparam int unsigned LANES       = 16,
    localparam int unsigned LANE_W      = 2 * MAC_ACC_W,
    localparam int unsigned WORD_W      = LANES * LANE_W,
    localparam int unsigned TRACE_W     = 55
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ctl_all_enable,
    input logic           ctl_all_soft_reset,
    input cm_static_cfg_t ctl_all_static,

    // timing
    input cm_epoch_t                  tim_all_ul_epoch_cur,
    input cm_epoch_t                  tim_all_ul_epoch_next,
    input logic                       tim_ws_ul_slot_start,
    input logic      [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    input logic                       tim_all_realign,

    // drain beats from the MAC array
    input  logic                              mac_cov_drain_valid,
    output logic                              cov_mac_drain_ready,
    input  logic [ SUBBAND_W-1:0]             mac_cov_drain_subband,
    input  logic [ABS_SLOT_W-1:0]             mac_cov_drain_abs_slot,
    input  logic [          11:0]             mac_cov_drain_entry_base,
    input  logic [     LANES-1:0][LANE_W-1:0] mac_cov_drain_entry,

    // occasions and averaging passes
    output logic                           cov_seq_occ_valid,
    input  logic                           seq_cov_occ_take,
    output logic                           cov_seq_occ_bank,
    output logic          [ABS_SLOT_W-1:0] cov_seq_occ_abs_slot,
    output cm_epoch_cfg_t                  cov_seq_occ_cfg,
    output logic                           cov_seq_occ_cold,
    input  logic                           seq_cov_avg_start,
    input  logic                           seq_cov_avg_bank,
    input  logic          [ SUBBAND_W-1:0] seq_cov_avg_subband,
    input  logic          [           3:0] seq_cov_avg_k,
    input  logic                           seq_cov_avg_release,
    output logic                           cov_seq_avg_done,
    output logic                           cov_seq_avg_restart,
    output logic signed   [   TRACE_W-1:0] cov_seq_trace,
    output logic          [SUBBAND_MAX-1:0] cov_seq_avg_clear,

    // averaged matrix reads
    input  logic                             nrm_cov_rd_valid,
    input  logic [SUBBAND_W-1:0]             nrm_cov_rd_subband,
    input  logic [          7:0]             nrm_cov_rd_word,
    output logic [  2*LANES-1:0][LANE_W-1:0] cov_nrm_rd_data,

    output cm_alarm_t cov_ctl_alarm,
    output logic      cov_ctl_quiet
);

  // ---------------------------------------------------------------------------
  // SIZES AND TABLES
  // ---------------------------------------------------------------------------
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned WORDS = (ENTRIES + LANES - 1) / LANES;
  localparam int unsigned HALF = (WORDS + 1) / 2;
  localparam int unsigned RAM_DEPTH = N_SUB * HALF;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_IDX_W = 8;
  localparam int unsigned GUARD_W = $clog2(CLOSE_GUARD + 1);
  localparam int unsigned BANKS = 2;
  localparam int unsigned GUARDS = 2;
  localparam int unsigned KIND_AVG = 2;

  // One bit per entry, set on the diagonal
  function automatic logic [WORDS*LANES-1:0] diagonal_table();
    logic [WORDS*LANES-1:0] table_bits;
    int unsigned row_start;
    table_bits = '0;
    row_start  = 0;
    for (int unsigned row = 0; row < N_ANT; row++) begin
      table_bits[row_start] = 1'b1;
      row_start += N_ANT - row;
    end
    return table_bits;
  endfunction

  localparam logic [WORDS*LANES-1:0] DIAGONAL = diagonal_table();

  typedef enum logic [1:0] {
    BANK_FREE   = 2'd0,
    BANK_OPEN   = 2'd1,
    BANK_CLOSED = 2'd2,
    BANK_BUSY   = 2'd3
  } bank_state_e;

  typedef struct packed {
    logic                  bank;
    logic [SUBBAND_W-1:0]  subband;
    logic [WORD_IDX_W-1:0] word;
  } drain_tag_t;

  function automatic logic [RAM_ADDR_W-1:0] ram_address(logic [SUBBAND_W-1:0] subband, logic [WORD_IDX_W-1:0] word);
    return RAM_ADDR_W'(32'(subband) * HALF + 32'(word >> 1));
  endfunction

  function automatic logic [LANES-1:0] diagonal_lanes(logic [WORD_IDX_W-1:0] word);
    logic [LANES-1:0] lanes;
    lanes = '0;
    for (int unsigned w = 0; w < WORDS; w++) begin
      if (32'(word) == w) lanes = DIAGONAL[w*LANES+:LANES];
    end
    return lanes;
  endfunction

  logic active;
  logic abandon;
  logic soft_reset_s1;
  logic unused_static;
  logic static_ant64_s1;
  logic ant64_change;

  assign unused_static = ^{ctl_all_static, tim_all_ul_epoch_cur.first_slot};
  logic phase;

  // UL16 has one antenna count whatever the setting, so it never sees a change
  assign ant64_change = (N_ANT == 64) && (ctl_all_static.ant64 != static_ant64_s1);

  // A soft reset, the flush of a disable among them, and an antenna count change drop the occasions still
  // accumulating. The cycle of either takes no beat and offers nothing.
  assign abandon = ctl_all_soft_reset || ant64_change;
  assign active = ctl_all_enable && !abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_s1 <= 1'b0;
      phase         <= 1'b0;
    end else begin
      soft_reset_s1 <= ctl_all_soft_reset;
      phase         <= !phase;
    end
  end

  assign cov_ctl_quiet = ctl_all_soft_reset && soft_reset_s1;

  // ---------------------------------------------------------------------------
  // OCCASIONS
  // ---------------------------------------------------------------------------
  bank_state_e                    bank_state        [BANKS];
  logic          [ABS_SLOT_W-1:0] bank_slot         [BANKS];
  cm_epoch_cfg_t                  bank_cfg          [BANKS];
  logic                           open_valid;
  logic                           open_bank;
  logic                           newest_valid;
  logic          [ABS_SLOT_W-1:0] newest_slot;
  logic                           closed_first;
  logic          [    GUARDS-1:0] guard_active;
  logic          [   GUARD_W-1:0] guard_count       [GUARDS];
  logic          [ABS_SLOT_W-1:0] guard_slot        [GUARDS];
  logic          [    GUARDS-1:0] guard_expire;
  logic          [    GUARDS-1:0] guard_older;
  logic                           guard_pick;  // entry taken by the next slot start
  logic                           shut_valid;  // every slot before shut_slot is closed
  logic          [ABS_SLOT_W-1:0] shut_slot;
  logic                           mark_pending;  // a skip since the last open
  logic          [     BANKS-1:0] bank_marked;

  logic                           beat_take;
  logic                           beat_newer;
  logic                           beat_same;
  logic                           beat_open_new;
  logic                           beat_push;
  logic                           take_bank;
  logic                           take_free;
  logic                           guard_close;
  logic                           beat_late;
  logic                           shut_close;
  logic                           close_open;
  cm_epoch_cfg_t                  beat_cfg;
  logic          [     BANKS-1:0] bank_pending;
  logic          [     BANKS-1:0] bank_kill;
  logic          [     BANKS-1:0] bank_offerable;
  logic                           pass_release;
  logic                           pass_release_bank;
  logic                           queue_room;

  assign beat_take = mac_cov_drain_valid && cov_mac_drain_ready;
  assign beat_same = newest_valid && (mac_cov_drain_abs_slot == newest_slot);
  assign beat_newer = !newest_valid || (slot_reached(mac_cov_drain_abs_slot, newest_slot) && !beat_same);
  assign beat_late = shut_valid && slot_before(mac_cov_drain_abs_slot, shut_slot);
  assign beat_open_new = beat_take && active && beat_newer && !beat_late;
  // An early frame pulse can start a slot inside the guard of the previous one, so two guards run side by side
  always_comb begin
    for (int unsigned g = 0; g < GUARDS; g++) begin
      guard_expire[g] = guard_active[g] && (guard_count[g] == '0);
      guard_older[g]  = slot_before(bank_slot[open_bank], guard_slot[g]);
    end
    guard_pick = guard_active[0] && !guard_expire[0];
  end

  assign guard_close = open_valid && |(guard_expire & guard_older);
  // An occasion opened by a beat in the last cycle of its guard closes in the next cycle
  assign shut_close = shut_valid && open_valid && slot_before(bank_slot[open_bank], shut_slot);
  assign close_open = open_valid && (beat_open_new || guard_close || shut_close) && active;

  // A bank that closes in this cycle still reads as open, so it is never retaken at once
  assign take_free = (bank_state[0] == BANK_FREE) || (bank_state[1] == BANK_FREE);
  assign take_bank = (bank_state[0] == BANK_FREE) ? 1'b0 : 1'b1;

  assign beat_cfg = slot_reached(mac_cov_drain_abs_slot, tim_all_ul_epoch_next.first_slot) ?
      tim_all_ul_epoch_next.cfg : tim_all_ul_epoch_cur.cfg;

  assign beat_push = beat_take && active && !beat_late &&
      ((beat_newer && take_free) || (beat_same && open_valid && !tim_all_realign));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        bank_state[b] <= BANK_FREE;
        bank_slot[b]  <= '0;
        bank_cfg[b]   <= '0;
      end
      open_valid    <= 1'b0;
      open_bank     <= 1'b0;
      newest_valid  <= 1'b0;
      newest_slot   <= '0;
      closed_first  <= 1'b0;
      guard_active  <= '0;
      for (int unsigned g = 0; g < GUARDS; g++) begin
        guard_count[g] <= '0;
        guard_slot[g]  <= '0;
      end
      shut_valid    <= 1'b0;
      shut_slot     <= '0;
      mark_pending  <= 1'b0;
      bank_marked   <= '0;
      cov_ctl_alarm <= '0;
    end else begin
      cov_ctl_alarm <= '0;

      // guards after slot starts
      // They run through a soft reset, so that a late beat after the reset still finds its slot closed.
      for (int unsigned g = 0; g < GUARDS; g++) begin
        if (guard_expire[g]) begin
          guard_active[g] <= 1'b0;
          shut_valid      <= 1'b1;
          shut_slot       <= guard_slot[g];
          // A closed newest slot is forgotten, so that one from 2^15 slots ago never makes new slots look old
          if (slot_before(newest_slot, guard_slot[g])) newest_valid <= 1'b0;
        end else if (guard_active[g]) begin
          guard_count[g] <= guard_count[g] - 1'b1;
        end
      end
      if (tim_ws_ul_slot_start) begin
        guard_active[guard_pick] <= 1'b1;
        guard_count[guard_pick]  <= GUARD_W'(CLOSE_GUARD - 1);
        guard_slot[guard_pick]   <= tim_ws_ul_abs_slot;
      end

      // Absolute slots restart from 0 at the next enable, so the newest and closed slots and the running guards
      // are forgotten while disabled
      if (!ctl_all_enable) begin
        newest_valid <= 1'b0;
        shut_valid   <= 1'b0;
        guard_active <= '0;
      end

      if (ctl_all_soft_reset) begin
        for (int unsigned b = 0; b < BANKS; b++) bank_state[b] <= BANK_FREE;
        open_valid   <= 1'b0;
        mark_pending <= 1'b0;
      end else begin
        // antenna count change, close, realign, open
        if (ant64_change) begin
          for (int unsigned b = 0; b < BANKS; b++) begin
            if (bank_state[b] != BANK_BUSY) bank_state[b] <= BANK_FREE;
          end
          open_valid <= 1'b0;
        end else if (tim_all_realign && open_valid) begin
          bank_state[open_bank] <= BANK_FREE;
          open_valid            <= 1'b0;
        end else if (close_open) begin
          bank_state[open_bank] <= BANK_CLOSED;
          open_valid            <= 1'b0;
          closed_first          <= (bank_state[!open_bank] == BANK_CLOSED) ? !open_bank : open_bank;
        end

        if (beat_open_new) begin
          newest_valid <= 1'b1;
          newest_slot  <= mac_cov_drain_abs_slot;
          if (take_free) begin
            bank_state[take_bank]  <= BANK_OPEN;
            bank_slot[take_bank]   <= mac_cov_drain_abs_slot;
            bank_cfg[take_bank]    <= beat_cfg;
            bank_marked[take_bank] <= mark_pending;
            open_valid             <= 1'b1;
            open_bank              <= take_bank;
            mark_pending           <= 1'b0;
          end else begin
            cov_ctl_alarm.no_bank <= 1'b1;
            mark_pending          <= 1'b1;
          end
        end

        // sequencer takes and releases
        if (seq_cov_occ_take) bank_state[cov_seq_occ_bank] <= BANK_BUSY;
        if (pass_release) bank_state[pass_release_bank] <= BANK_FREE;
      end
    end
  end

  // Oldest closed occasion whose beats have all been written
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_offerable[b] = (bank_state[b] == BANK_CLOSED) && !bank_pending[b];
    end
    if ((bank_state[0] == BANK_CLOSED) && (bank_state[1] == BANK_CLOSED)) begin
      cov_seq_occ_bank  = closed_first;
      cov_seq_occ_valid = bank_offerable[closed_first] && !abandon;
    end else begin
      cov_seq_occ_bank  = (bank_state[0] == BANK_CLOSED) ? 1'b0 : 1'b1;
      cov_seq_occ_valid = (bank_offerable[0] || bank_offerable[1]) && !abandon;
    end
  end

  assign cov_seq_occ_abs_slot = bank_slot[cov_seq_occ_bank];
  assign cov_seq_occ_cfg      = bank_cfg[cov_seq_occ_bank];
  assign cov_seq_occ_cold     = bank_marked[cov_seq_occ_bank];

  // A taken bank holds no drain beat, so killing every bank on an antenna count change spares its passes
  always_comb begin
    bank_kill = '0;
    if (abandon) bank_kill = '1;
    else if (tim_all_realign && open_valid) bank_kill[open_bank] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // WRITTEN FLAGS
  // ---------------------------------------------------------------------------
  logic       [     WORDS-1:0] written             [BANKS][N_SUB];
  logic                        drain_issue;
  drain_tag_t                  drain_issue_tag;
  logic                        drain_issue_written;
  logic                        pass_issue;
  logic                        pass_bank;
  logic       [ SUBBAND_W-1:0] pass_subband;
  logic       [WORD_IDX_W-1:0] pass_word;
  logic                        pass_written;

  // Words past the matrix never occur, and read as unwritten
  localparam int unsigned FLAG_W = $clog2(WORDS);

  function automatic logic [FLAG_W-1:0] flag_index(logic [WORD_IDX_W-1:0] word);
    return (32'(word) < WORDS) ? FLAG_W'(word) : '0;
  endfunction

  logic drain_word_in_range;
  logic pass_word_in_range;

  assign drain_word_in_range = (32'(drain_issue_tag.word) < WORDS);
  assign pass_word_in_range = (32'(pass_word) < WORDS);
  assign drain_issue_written = drain_word_in_range && written[drain_issue_tag.bank][drain_issue_tag.subband][flag_index(
      drain_issue_tag.word
  )];
  assign pass_written = pass_word_in_range && written[pass_bank][pass_subband][flag_index(pass_word)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned s = 0; s < N_SUB; s++) written[b][s] <= '0;
      end
    end else begin
      if (drain_issue && drain_word_in_range) begin
        written[drain_issue_tag.bank][drain_issue_tag.subband][flag_index(drain_issue_tag.word)] <= 1'b1;
      end
      if (beat_open_new && take_free && !ctl_all_soft_reset) begin
        for (int unsigned s = 0; s < N_SUB; s++) written[take_bank][s] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN QUEUE
  // ---------------------------------------------------------------------------
  logic                    queue_valid[2];
  drain_tag_t              queue_tag  [2];
  logic       [WORD_W-1:0] queue_data [2];
  logic                    queue_pop;
  drain_tag_t              push_tag;

  assign push_tag.bank = beat_newer ? take_bank : open_bank;
  assign push_tag.subband = mac_cov_drain_subband;
  assign push_tag.word = WORD_IDX_W'(mac_cov_drain_entry_base >> 4);

  // A word of even address is issued only on an even phase, so its write three cycles
  // later meets a read of the other parity.
  assign queue_pop = queue_valid[0] && (queue_tag[0].word[0] == phase) && !bank_kill[queue_tag[0].bank];
  assign drain_issue = queue_pop;
  assign drain_issue_tag = queue_tag[0];
  assign queue_room = !queue_valid[1] || queue_pop;
  assign cov_mac_drain_ready = ctl_all_soft_reset || !ctl_all_enable || queue_room;

  logic queue_keep[2];
  logic queue_shift;
  logic queue_valid_next[2];
  logic push_low;

  always_comb begin
    queue_keep[0] = queue_valid[0] && !bank_kill[queue_tag[0].bank] && !queue_pop;
    queue_keep[1] = queue_valid[1] && !bank_kill[queue_tag[1].bank];
    queue_shift = !queue_keep[0] && queue_keep[1];
    queue_valid_next[0] = queue_keep[0] || queue_keep[1];
    queue_valid_next[1] = queue_keep[0] && queue_keep[1];
    push_low = !queue_valid_next[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid[0] <= 1'b0;
      queue_valid[1] <= 1'b0;
      queue_tag[0]   <= '0;
      queue_tag[1]   <= '0;
    end else begin
      queue_valid[0] <= queue_valid_next[0] || beat_push;
      queue_valid[1] <= queue_valid_next[1] || (beat_push && !push_low);
      if (beat_push && push_low) queue_tag[0] <= push_tag;
      else if (queue_shift) queue_tag[0] <= queue_tag[1];
      if (beat_push && !push_low) queue_tag[1] <= push_tag;
    end
  end

  // Data follows the same moves without reset
  always_ff @(posedge clk) begin
    if (beat_push && push_low) queue_data[0] <= mac_cov_drain_entry;
    else if (queue_shift) queue_data[0] <= queue_data[1];
    if (beat_push && !push_low) queue_data[1] <= mac_cov_drain_entry;
  end

  // ---------------------------------------------------------------------------
  // DRAIN READ-MODIFY-WRITE
  // ---------------------------------------------------------------------------
  logic                                drain_valid_s1;
  drain_tag_t                          drain_tag_s1;
  logic                                drain_written_s1;
  logic       [ LANES-1:0]             drain_diag_s1;
  logic       [ LANES-1:0][LANE_W-1:0] drain_new_s1;
  logic                                drain_valid_s2;
  drain_tag_t                          drain_tag_s2;
  logic                                drain_written_s2;
  logic       [ LANES-1:0]             drain_diag_s2;
  logic       [ LANES-1:0][LANE_W-1:0] drain_new_s2;
  logic       [ LANES-1:0][LANE_W-1:0] drain_old_s2;
  logic                                drain_valid_s3;
  drain_tag_t                          drain_tag_s3;
  logic       [ LANES-1:0][LANE_W-1:0] drain_sum_s3;
  logic       [ LANES-1:0][LANE_W-1:0] drain_sum_next;
  logic       [WORD_W-1:0]             ram_rdata        [3][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_s1 <= 1'b0;
      drain_valid_s2 <= 1'b0;
      drain_valid_s3 <= 1'b0;
      drain_tag_s1   <= '0;
      drain_tag_s2   <= '0;
      drain_tag_s3   <= '0;
    end else begin
      drain_valid_s1 <= drain_issue;
      drain_valid_s2 <= drain_valid_s1 && !bank_kill[drain_tag_s1.bank];
      drain_valid_s3 <= drain_valid_s2 && !bank_kill[drain_tag_s2.bank];
      if (drain_issue) drain_tag_s1 <= drain_issue_tag;
      if (drain_valid_s1) drain_tag_s2 <= drain_tag_s1;
      if (drain_valid_s2) drain_tag_s3 <= drain_tag_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      drain_written_s1 <= drain_issue_written;
      drain_diag_s1    <= diagonal_lanes(drain_issue_tag.word);
      drain_new_s1     <= queue_data[0];
    end
    if (drain_valid_s1) begin
      drain_written_s2 <= drain_written_s1;
      drain_diag_s2    <= drain_diag_s1;
      drain_new_s2     <= drain_new_s1;
      drain_old_s2     <= ram_rdata[{1'b0, drain_tag_s1.bank}][drain_tag_s1.word[0]];
    end
    if (drain_valid_s2) drain_sum_s3 <= drain_sum_next;
  end

  // Read-modify-write sums, carry-select for the same reason as the averaging sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_drain_add
    logic [MAC_ACC_W-1:0] old_part[2];
    logic [MAC_ACC_W-1:0] new_part[2];

    assign old_part[0] = drain_written_s2 ? drain_old_s2[lane][MAC_ACC_W-1:0] : '0;
    assign old_part[1] = drain_written_s2 ? drain_old_s2[lane][LANE_W-1:MAC_ACC_W] : '0;
    assign new_part[0] = drain_new_s2[lane][MAC_ACC_W-1:0];
    assign new_part[1] = drain_diag_s2[lane] ? '0 : drain_new_s2[lane][LANE_W-1:MAC_ACC_W];

    for (genvar part = 0; part < 2; part++) begin : g_part
      cm_add_select #(
          .WIDTH(MAC_ACC_W)
      ) u_add (
          .a       (old_part[part]),
          .b       (new_part[part]),
          .carry_in(1'b0),
          .sum     (drain_sum_next[lane][part*MAC_ACC_W+:MAC_ACC_W])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // AVERAGING PASS
  // ---------------------------------------------------------------------------
  logic                                     pass_running;
  logic        [           3:0]             pass_k;
  logic                                     pass_replace;
  logic                                     pass_clean;
  logic                                     pass_release_flag;
  logic                                     pass_pending;  // started, trace not yet handed over
  logic        [     N_SUB-1:0]             avg_valid;
  logic                                     pass_last_issue;
  logic                                     avg_write_valid;
  logic        [WORD_IDX_W-1:0]             avg_write_word;
  logic        [     LANES-1:0][LANE_W-1:0] avg_write_data;
  logic                                     avg_done;
  logic signed [   TRACE_W-1:0]             avg_trace;

  assign pass_issue        = pass_running;
  assign pass_last_issue   = pass_issue && (32'(pass_word) == WORDS - 1);
  assign pass_release      = pass_last_issue && pass_release_flag;
  assign pass_release_bank = pass_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_running        <= 1'b0;
      pass_bank           <= 1'b0;
      pass_subband        <= '0;
      pass_word           <= '0;
      pass_k              <= '0;
      pass_replace        <= 1'b0;
      pass_clean          <= 1'b0;
      pass_release_flag   <= 1'b0;
      pass_pending        <= 1'b0;
      avg_valid           <= '0;
      static_ant64_s1     <= 1'b1;  // reset value of STATIC0.ANT64, so a reset alone is no change
      cov_seq_avg_done    <= 1'b0;
      cov_seq_avg_restart <= 1'b0;
      cov_seq_trace       <= '0;
    end else begin
      static_ant64_s1  <= ctl_all_static.ant64;
      cov_seq_avg_done <= 1'b0;

      if (ctl_all_soft_reset) begin
        pass_running <= 1'b0;
        pass_clean   <= 1'b0;
        pass_pending <= 1'b0;
      end else begin
        if (seq_cov_avg_start && !pass_running) begin
          pass_running                   <= 1'b1;
          pass_bank                      <= seq_cov_avg_bank;
          pass_subband                   <= seq_cov_avg_subband;
          pass_word                      <= '0;
          pass_k                         <= seq_cov_avg_k;
          pass_replace                   <= !avg_valid[seq_cov_avg_subband] || ant64_change;
          pass_clean                     <= 1'b1;
          pass_pending                   <= 1'b1;
          pass_release_flag              <= seq_cov_avg_release;
          avg_valid[seq_cov_avg_subband] <= 1'b0;
        end else if (pass_issue) begin
          pass_word <= pass_word + 1'b1;
          if (pass_last_issue) pass_running <= 1'b0;
        end

        // The flag turns valid after the last write-back of an undisturbed pass
        if (avg_done) begin
          cov_seq_avg_done        <= 1'b1;
          cov_seq_avg_restart     <= pass_replace;
          cov_seq_trace           <= avg_trace;
          avg_valid[pass_subband] <= pass_clean && !ant64_change;
          pass_pending            <= 1'b0;
        end
      end

      if (ant64_change) begin
        avg_valid  <= '0;
        pass_clean <= 1'b0;
      end
    end
  end

  // AVG valid clears for the sequencer, in the cycle of their cause
  always_comb begin
    cov_seq_avg_clear = '0;
    for (int unsigned s = 0; s < N_SUB; s++) begin
      cov_seq_avg_clear[s] = ant64_change ||
          (ctl_all_soft_reset && pass_pending && (32'(pass_subband) == s));
    end
  end

  logic [LANES-1:0][LANE_W-1:0] pass_acc_rdata[2];

  assign pass_acc_rdata[0] = ram_rdata[{1'b0, pass_bank}][0];
  assign pass_acc_rdata[1] = ram_rdata[{1'b0, pass_bank}][1];

  cm_cov_store_avg #(
      .LANES     (LANES),
      .WORD_IDX_W(WORD_IDX_W),
      .TRACE_W   (TRACE_W)
  ) u_avg (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (ctl_all_soft_reset),
      .issue         (pass_issue),
      .issue_word    (pass_word),
      .issue_written (pass_written),
      .issue_diagonal(diagonal_lanes(pass_word)),
      .replace       (pass_replace),
      .k             (pass_k),
      .acc_rdata     (pass_acc_rdata),
      .avg_rdata     (ram_rdata[KIND_AVG]),
      .write_valid   (avg_write_valid),
      .write_word    (avg_write_word),
      .write_data    (avg_write_data),
      .done          (avg_done),
      .trace         (avg_trace)
  );

  // ---------------------------------------------------------------------------
  // NORMALIZER READS
  // ---------------------------------------------------------------------------
  logic [RAM_ADDR_W-1:0] nrm_address  [2];
  logic                  nrm_valid_s1;
  logic                  nrm_odd_s1;

  // The other half reads the next word, or the one before the last word. Its address is one of three sums
  // formed side by side, so no increment of the word sits in front of the address adder on this port path.
  always_comb begin
    logic [RAM_ADDR_W-1:0] same_half;
    logic [RAM_ADDR_W-1:0] half_after;
    logic [RAM_ADDR_W-1:0] half_before;
    logic [RAM_ADDR_W-1:0] other_half;
    same_half   = ram_address(nrm_cov_rd_subband, nrm_cov_rd_word);
    half_after  = RAM_ADDR_W'(32'(nrm_cov_rd_subband) * HALF + 32'(nrm_cov_rd_word >> 1) + 1);
    half_before = RAM_ADDR_W'(32'(nrm_cov_rd_subband) * HALF + 32'(nrm_cov_rd_word >> 1) - 1);
    if (32'(nrm_cov_rd_word) + 1 < WORDS) other_half = nrm_cov_rd_word[0] ? half_after : same_half;
    else other_half = nrm_cov_rd_word[0] ? same_half : half_before;
    for (int unsigned h = 0; h < 2; h++) begin
      nrm_address[h] = (nrm_cov_rd_word[0] == h[0]) ? same_half : other_half;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_valid_s1 <= 1'b0;
      nrm_odd_s1   <= 1'b0;
    end else begin
      nrm_valid_s1 <= nrm_cov_rd_valid;
      if (nrm_cov_rd_valid) nrm_odd_s1 <= nrm_cov_rd_word[0];
    end
  end

  always_ff @(posedge clk) begin
    if (nrm_valid_s1) begin
      cov_nrm_rd_data[LANES-1:0] <= nrm_odd_s1 ? ram_rdata[KIND_AVG][1] : ram_rdata[KIND_AVG][0];
      cov_nrm_rd_data[2*LANES-1:LANES] <= nrm_odd_s1 ? ram_rdata[KIND_AVG][0] : ram_rdata[KIND_AVG][1];
    end
  end

  // ---------------------------------------------------------------------------
  // RAMS
  // ---------------------------------------------------------------------------
  logic                  ram_en   [3][2];
  logic                  ram_we   [3][2];
  logic [RAM_ADDR_W-1:0] ram_addr [3][2];
  logic [    WORD_W-1:0] ram_wdata[3][2];

  always_comb begin
    for (int unsigned kind = 0; kind < 3; kind++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        ram_en[kind][h]    = 1'b0;
        ram_we[kind][h]    = 1'b0;
        ram_addr[kind][h]  = '0;
        ram_wdata[kind][h] = '0;
      end
    end

    // A killed write or read keeps its address, because no other access can meet it on the same RAM (drain
    // parity, and a pass reads a bank that no queued or written beat belongs to). The soft reset and the
    // realignment then reach only the enables, not the address fanout of the macros.
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        ram_wdata[b][h] = drain_sum_s3;
        if (drain_valid_s3 && drain_tag_s3.bank == b[0] && drain_tag_s3.word[0] == h[0]) begin
          ram_en[b][h]   = !bank_kill[drain_tag_s3.bank];
          ram_we[b][h]   = !bank_kill[drain_tag_s3.bank];
          ram_addr[b][h] = ram_address(drain_tag_s3.subband, drain_tag_s3.word);
        end else if (queue_valid[0] && queue_tag[0].word[0] == phase && queue_tag[0].bank == b[0] &&
                     queue_tag[0].word[0] == h[0]) begin
          ram_en[b][h]   = !bank_kill[queue_tag[0].bank];
          ram_addr[b][h] = ram_address(queue_tag[0].subband, queue_tag[0].word);
        end else if (pass_issue && pass_bank == b[0] && pass_word[0] == h[0]) begin
          ram_en[b][h]   = 1'b1;
          ram_addr[b][h] = ram_address(pass_subband, pass_word);
        end
      end
    end

    for (int unsigned h = 0; h < 2; h++) begin
      if (avg_write_valid && avg_write_word[0] == h[0]) begin
        ram_en[KIND_AVG][h]    = 1'b1;
        ram_we[KIND_AVG][h]    = 1'b1;
        ram_addr[KIND_AVG][h]  = ram_address(pass_subband, avg_write_word);
        ram_wdata[KIND_AVG][h] = avg_write_data;
      end else if (pass_issue && pass_word[0] == h[0]) begin
        ram_en[KIND_AVG][h]   = 1'b1;
        ram_addr[KIND_AVG][h] = ram_address(pass_subband, pass_word);
      end else if (nrm_cov_rd_valid) begin
        ram_en[KIND_AVG][h]   = 1'b1;
        ram_addr[KIND_AVG][h] = nrm_address[h];
      end
    end
  end

  for (genvar kind = 0; kind < 3; kind++) begin : g_kind
    for (genvar h = 0; h < 2; h++) begin : g_half
      cm_ram_1p #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[kind][h]),
          .we   (ram_we[kind][h]),
          .addr (ram_addr[kind][h]),
          .wdata(ram_wdata[kind][h]),
          .rdata(ram_rdata[kind][h])
      );
    end
  end

  // Beats of each bank still queued or in the read-modify-write pipeline
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_pending[b] = (queue_valid[0] && queue_tag[0].bank == b[0]) ||
          (queue_valid[1] && queue_tag[1].bank == b[0]) ||
          (drain_valid_s1 && drain_tag_s1.bank == b[0]) ||
          (drain_valid_s2 && drain_tag_s2.bank == b[0]) ||
          (drain_valid_s3 && drain_tag_s3.bank == b[0]);
    end
  end

endmodule
