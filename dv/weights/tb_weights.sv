// Weight store activation, bank ownership, deadline and soft reset cases.
module tb_weights;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 16;
  parameter int unsigned N_BEAM = N_ANT / 4;

  localparam int unsigned N_COL = N_ANT / 2;
  localparam int unsigned SLOT_CYCLES = 300;
  localparam int unsigned JOB_OFFSET = 20;  // cycles into the slot after the occasion before jobs start

  typedef logic [CPX_W-1:0] cpx_t;

  typedef struct {
    int unsigned            slot;
    logic [SUBBAND_MAX-1:0] mask;
    int unsigned            set_id;
  } activation_t;

  typedef struct {
    int unsigned slot;  // occasion slot, also the set's identity
    int unsigned d_delay;
    logic [SUBBAND_MAX-1:0] keep;
    int unsigned hold_slot;  // complete no earlier than this slot (0 for at once)
    bit reset_after;  // soft reset once the set is complete
    bit at_boundary;  // complete exactly in the cycle of the hold slot's pulse
    int unsigned start_slot;  // first job no earlier than this slot (0 for the next one)
  } occasion_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                              ctl_all_soft_reset;
  logic                                              sel_ws_wr_valid;
  logic      [  SUBBAND_W-1:0]                       sel_ws_wr_subband;
  logic                                              sel_ws_wr_bank;
  logic      [            3:0]                       sel_ws_wr_beam;
  logic      [      N_ANT-1:0][CPX_W-1:0]            sel_ws_wr_weights;
  logic                                              mac_ws_rd_valid;
  logic      [  SUBBAND_W-1:0]                       mac_ws_rd_subband;
  logic      [ ABS_SLOT_W-1:0]                       mac_ws_rd_abs_slot;
  logic                                              mac_ws_rd_half;
  logic      [     N_BEAM-1:0][N_COL-1:0][CPX_W-1:0] ws_mac_weight;
  logic                                              mac_ws_ul_idle;
  logic                                              tim_ws_ul_slot_valid;
  logic      [ ABS_SLOT_W-1:0]                       tim_ws_ul_abs_slot;
  logic                                              seq_ws_job_valid;
  logic      [ ABS_SLOT_W-1:0]                       seq_ws_job_abs_slot;
  logic      [            2:0]                       seq_ws_job_d_delay;
  logic      [SUBBAND_MAX-1:0]                       ws_seq_bank_free;
  logic      [SUBBAND_MAX-1:0]                       ws_seq_bank;
  logic                                              seq_ws_set_valid;
  logic      [ ABS_SLOT_W-1:0]                       seq_ws_set_abs_slot;
  logic      [            2:0]                       seq_ws_set_d_delay;
  logic      [SUBBAND_MAX-1:0]                       seq_ws_set_mask;
  logic      [SUBBAND_MAX-1:0]                       seq_ws_set_keep;
  cm_alarm_t                                         ws_ctl_alarm;
  logic                                              ws_ctl_quiet;

  cm_weight_store #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM)
  ) u_ws (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_all_soft_reset  (ctl_all_soft_reset),
      .sel_ws_wr_valid     (sel_ws_wr_valid),
      .sel_ws_wr_subband   (sel_ws_wr_subband),
      .sel_ws_wr_bank      (sel_ws_wr_bank),
      .sel_ws_wr_beam      (sel_ws_wr_beam),
      .sel_ws_wr_weights   (sel_ws_wr_weights),
      .mac_ws_rd_valid     (mac_ws_rd_valid),
      .mac_ws_rd_subband   (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot  (mac_ws_rd_abs_slot),
      .mac_ws_rd_half      (mac_ws_rd_half),
      .ws_mac_weight       (ws_mac_weight),
      .mac_ws_ul_idle      (mac_ws_ul_idle),
      .tim_ws_ul_slot_valid(tim_ws_ul_slot_valid),
      .tim_ws_ul_abs_slot  (tim_ws_ul_abs_slot),
      .seq_ws_job_valid    (seq_ws_job_valid),
      .seq_ws_job_abs_slot (seq_ws_job_abs_slot),
      .seq_ws_job_d_delay  (seq_ws_job_d_delay),
      .ws_seq_bank_free    (ws_seq_bank_free),
      .ws_seq_bank         (ws_seq_bank),
      .seq_ws_set_valid    (seq_ws_set_valid),
      .seq_ws_set_abs_slot (seq_ws_set_abs_slot),
      .seq_ws_set_d_delay  (seq_ws_set_d_delay),
      .seq_ws_set_mask     (seq_ws_set_mask),
      .seq_ws_set_keep     (seq_ws_set_keep),
      .ws_ctl_alarm        (ws_ctl_alarm),
      .ws_ctl_quiet        (ws_ctl_quiet)
  );

  // EXPECTATIONS
  // Each scenario lists the slot at which each set must go live; the reads are checked against it.
  activation_t activations[$];
  occasion_t occasions[$];
  int unsigned current_slot;
  int unsigned slot_cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned alarms_seen;
  int unsigned alarms_expected;
  int unsigned first_write_slot[int unsigned];  // per set, slot of its first write

  function automatic cpx_t pattern(int unsigned set_id, int unsigned subband, int unsigned beam,
                                   int unsigned antenna);
    return {8'(set_id), 8'(subband), 8'(beam), 8'(antenna)};
  endfunction

  function automatic int unsigned expected_set(int unsigned slot, int unsigned subband);
    int unsigned set_id;
    set_id = 0;
    foreach (activations[i]) begin
      if (activations[i].slot <= slot && activations[i].mask[subband])
        set_id = activations[i].set_id;
    end
    return set_id;
  endfunction

  function automatic void expect_live(int unsigned slot, logic [SUBBAND_MAX-1:0] mask,
                                      int unsigned set_id);
    activation_t activation;
    activation.slot   = slot;
    activation.mask   = mask;
    activation.set_id = set_id;
    activations.push_back(activation);
  endfunction

  function automatic void add_occasion(
      int unsigned slot, int unsigned d_delay, logic [SUBBAND_MAX-1:0] keep, int unsigned hold_slot,
      bit reset_after, bit at_boundary = 0, int unsigned start_slot = 0);
    occasion_t occasion;
    occasion.slot = slot;
    occasion.d_delay = d_delay;
    occasion.keep = keep;
    occasion.hold_slot = hold_slot;
    occasion.reset_after = reset_after;
    occasion.at_boundary = at_boundary;
    occasion.start_slot = start_slot;
    occasions.push_back(occasion);
  endfunction

  // SLOT TIMING
  task automatic run_slots(int unsigned last_slot);
    while (current_slot < last_slot) begin
      @(negedge clk);
      if (slot_cycle == SLOT_CYCLES - 1) begin
        slot_cycle = 0;
        current_slot++;
        tim_ws_ul_abs_slot   = 16'(current_slot);
        tim_ws_ul_slot_valid = 1'b1;
      end else begin
        slot_cycle++;
        tim_ws_ul_slot_valid = 1'b0;
      end
    end
  endtask

  // READS
  // Most reads carry the current slot. For a few cycles after each boundary some carry the
  // previous slot, as vectors still in the ingress buffer would.
  int unsigned pending_set;
  int unsigned pending_subband;
  int unsigned pending_slot;
  int unsigned read_slot;  // slot of the request before it is cut to 16 bits
  logic pending_half;
  bit pending_valid;

  int unsigned read_percent;
  bit new_read_seen;  // vectors are in order, so no older slot follows a read of the current one
  int unsigned read_slot_seen;

  always @(negedge clk) begin
    if (current_slot != read_slot_seen) new_read_seen = 0;
    read_slot_seen = current_slot;
    if (rst_n && !ctl_all_soft_reset && current_slot > 0 && $urandom_range(
            0, 99
        ) < read_percent) begin
      int unsigned slot;
      slot = current_slot;
      if (slot_cycle < 6 && !new_read_seen && $urandom_range(0, 1) == 1) slot = current_slot - 1;
      if (slot == current_slot) new_read_seen = 1;
      mac_ws_rd_valid    <= 1'b1;
      mac_ws_rd_subband  <= 2'($urandom_range(0, 3));
      mac_ws_rd_abs_slot <= 16'(slot);
      read_slot          <= slot;
      mac_ws_rd_half     <= 1'($urandom_range(0, 1));
    end else begin
      mac_ws_rd_valid <= 1'b0;
    end
  end

  assign mac_ws_ul_idle = !mac_ws_rd_valid && (slot_cycle > 8);

  always @(posedge clk) begin
    if (pending_valid) begin
      for (int beam = 0; beam < N_BEAM; beam++) begin
        for (int col = 0; col < N_COL; col++) begin
          cpx_t expected;
          expected = (pending_set == 0) ? '0 :
              pattern(pending_set, pending_subband, beam, pending_half * N_COL + col);
          if (ws_mac_weight[beam][col] !== expected) begin
            $error(
                "slot %0d read of slot %0d subband %0d beam %0d col %0d: %h, expected set %0d (%h)",
                current_slot, pending_slot, pending_subband, beam, col, ws_mac_weight[beam][col],
                pending_set, expected);
            errors++;
          end
        end
      end
      reads_checked++;
    end
    pending_valid   <= rst_n && mac_ws_rd_valid;
    pending_subband <= mac_ws_rd_subband;
    pending_slot    <= read_slot;
    pending_half    <= mac_ws_rd_half;
    pending_set     <= expected_set(read_slot, mac_ws_rd_subband);
  end

  always @(posedge clk) begin
    if (rst_n && ws_ctl_alarm.deadline) begin
      alarms_seen++;
      $display("deadline alarm in slot %0d", current_slot);
    end
  end

  // SEQUENCER
  task automatic soft_reset();
    ctl_all_soft_reset = 1'b1;
    repeat (2) @(negedge clk);
    if (!ws_ctl_quiet) begin
      $error("weight store not quiet in soft reset");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
  endtask

  task automatic run_occasion(occasion_t occasion);
    while (current_slot < occasion.slot + 1 || current_slot < occasion.start_slot
           || slot_cycle < JOB_OFFSET) begin
      @(negedge clk);
    end
    seq_ws_job_valid    = 1'b1;
    seq_ws_job_abs_slot = 16'(occasion.slot);
    seq_ws_job_d_delay  = 3'(occasion.d_delay);
    @(negedge clk);
    seq_ws_job_valid = 1'b0;
    for (int subband = 0; subband < SUBBAND_MAX; subband++) begin
      if (occasion.keep[subband]) continue;
      while (!ws_seq_bank_free[subband]) @(negedge clk);
      if (!first_write_slot.exists(occasion.slot)) first_write_slot[occasion.slot] = current_slot;
      for (int beam = 0; beam < N_BEAM; beam++) begin
        sel_ws_wr_valid   = 1'b1;
        sel_ws_wr_subband = 2'(subband);
        sel_ws_wr_bank    = ws_seq_bank[subband];
        sel_ws_wr_beam    = 4'(beam);
        for (int antenna = 0; antenna < N_ANT; antenna++) begin
          sel_ws_wr_weights[antenna] = pattern(occasion.slot, subband, beam, antenna);
        end
        @(negedge clk);
        sel_ws_wr_valid = 1'b0;
      end
    end
    if (occasion.at_boundary) begin
      do @(posedge tim_ws_ul_slot_valid); while (tim_ws_ul_abs_slot != 16'(occasion.hold_slot));
    end else begin
      while (current_slot < occasion.hold_slot || (occasion.hold_slot != 0 && slot_cycle < 50)) begin
        @(negedge clk);
      end
    end
    seq_ws_set_valid    = 1'b1;
    seq_ws_set_abs_slot = 16'(occasion.slot);
    seq_ws_set_d_delay  = 3'(occasion.d_delay);
    seq_ws_set_mask     = '1;
    seq_ws_set_keep     = occasion.keep;
    @(negedge clk);
    seq_ws_set_valid = 1'b0;
    $display("set %0d complete in slot %0d cycle %0d", occasion.slot, current_slot, slot_cycle);
    if (occasion.reset_after) soft_reset();
  endtask

  task automatic run_sequencer();
    while (occasions.size() != 0) run_occasion(occasions.pop_front());
  endtask

  task automatic check_alarms(string scenario);
    if (alarms_seen != alarms_expected) begin
      $error("%s: %0d deadline alarms, expected %0d", scenario, alarms_seen, alarms_expected);
      errors++;
    end
    $display("%s done at slot %0d: %0d reads checked, %0d alarms", scenario, current_slot,
             reads_checked, alarms_seen);
  endtask

  // WATCHDOG
  // A lost handshake or a bank that is never freed would otherwise hang the run.
  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // SCENARIOS
  initial begin
    errors = 0;
    read_percent = 40;
    reads_checked = 0;
    alarms_seen = 0;
    alarms_expected = 0;
    current_slot = 0;
    slot_cycle = 0;
    pending_valid = 0;
    rst_n = 1'b0;
    ctl_all_soft_reset = 1'b0;
    sel_ws_wr_valid = 1'b0;
    sel_ws_wr_subband = '0;
    sel_ws_wr_bank = 1'b0;
    sel_ws_wr_beam = '0;
    sel_ws_wr_weights = '0;
    tim_ws_ul_slot_valid = 1'b0;
    tim_ws_ul_abs_slot = '0;
    seq_ws_job_valid = 1'b0;
    seq_ws_job_abs_slot = '0;
    seq_ws_job_d_delay = '0;
    seq_ws_set_valid = 1'b0;
    seq_ws_set_abs_slot = '0;
    seq_ws_set_d_delay = '0;
    seq_ws_set_mask = '0;
    seq_ws_set_keep = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Sounding in every slot at D = 2: each set goes live two slots after its occasion.
    for (int unsigned slot = 10; slot < 20; slot++) begin
      add_occasion(slot, 2, '0, 0, 0);
      expect_live(slot + 2, '1, slot);
    end
    fork
      run_slots(23);
      run_sequencer();
    join
    check_alarms("every slot, D = 2");

    // D = 4 with an occasion every two slots: the next set waits for the pending bank.
    for (int unsigned slot = 30; slot < 38; slot += 2) begin
      add_occasion(slot, 4, '0, 0, 0);
      expect_live(slot + 4, '1, slot);
    end
    fork
      run_slots(43);
      run_sequencer();
    join
    for (int unsigned slot = 32; slot < 38; slot += 2) begin
      if (first_write_slot[slot] < slot + 2) begin
        $error("set %0d written in slot %0d, before set %0d went live", slot,
               first_write_slot[slot], slot - 2);
        errors++;
      end
    end
    check_alarms("every two slots, D = 4");

    // D lowered from 4 to 2 between occasions: the newer set still goes live after the older
    // one, one slot late, with one deadline alarm.
    add_occasion(50, 4, '0, 0, 0);
    add_occasion(51, 2, '0, 0, 0);
    expect_live(54, '1, 50);
    expect_live(55, '1, 51);
    alarms_expected++;
    fork
      run_slots(57);
      run_sequencer();
    join
    check_alarms("D lowered");

    // A set completed after its go-live boundary raises the alarm and goes live one slot late.
    add_occasion(60, 2, '0, 62, 0);
    expect_live(63, '1, 60);
    alarms_expected++;
    fork
      run_slots(65);
      run_sequencer();
    join
    check_alarms("late set");

    // Subbands without energy keep the previous set.
    add_occasion(70, 2, 4'b0101, 0, 0);
    expect_live(72, 4'b1010, 70);
    fork
      run_slots(74);
      run_sequencer();
    join
    check_alarms("keep mask");

    // A soft reset abandons a complete set that is not live, and the next set is on time.
    add_occasion(80, 2, '0, 0, 1);
    add_occasion(83, 2, '0, 0, 0);
    expect_live(85, '1, 83);
    fork
      run_slots(87);
      run_sequencer();
    join
    check_alarms("soft reset");

    // A set completed in the very cycle of its go-live pulse is late by one slot.
    add_occasion(90, 2, '0, 92, 0, 1);
    expect_live(93, '1, 90);
    alarms_expected++;
    fork
      run_slots(95);
      run_sequencer();
    join
    check_alarms("complete on the boundary");

    // A set that keeps every subband completes while an older set waits, and changes nothing.
    add_occasion(100, 4, '0, 0, 0);
    add_occasion(101, 2, '1, 0, 0);
    add_occasion(103, 2, '0, 0, 0);
    expect_live(104, '1, 100);
    expect_live(105, '1, 103);
    fork
      run_slots(107);
      run_sequencer();
    join
    check_alarms("set with every subband kept");

    // With no traffic at all the old bank is released by the idle array, so sounding in every slot
    // at D = 2 still keeps up.
    read_percent = 0;
    for (int unsigned slot = 120; slot < 126; slot++) begin
      add_occasion(slot, 2, '0, 0, 0);
      expect_live(slot + 2, '1, slot);
    end
    fork
      run_slots(129);
      run_sequencer();
    join
    read_percent = 40;
    run_slots(131);
    check_alarms("every slot without traffic");

    // A set whose first job starts after its go-live slot has begun raises the alarm at that start.
    add_occasion(140, 2, '0, 0, 0, 0, 143);
    expect_live(144, '1, 140);
    alarms_expected++;
    fork
      run_slots(146);
      run_sequencer();
    join
    check_alarms("job started late");

    // The absolute slot number wraps from 65535 to 0 while sets wait and go live.
    current_slot = 65528;
    add_occasion(65531, 2, '0, 0, 0);
    add_occasion(65534, 4, '0, 0, 0);
    expect_live(65533, '1, 65531);
    expect_live(65538, '1, 65534);
    fork
      run_slots(65541);
      run_sequencer();
    join
    check_alarms("slot number wrap");

    if (reads_checked == 0) begin
      $error("no read compared");
      errors++;
    end
    $display("%0d reads compared, %0d alarms, %0d errors", reads_checked, alarms_seen, errors);
    if (errors == 0) $display("TEST PASSED tb_weights checks=%0d", reads_checked);
    else begin
      $display("TEST FAILED tb_weights errors=%0d", errors);
      $fatal(1, "FAIL");
    end
    $finish;
  end

endmodule
