// Weight store activation, bank ownership, deadline, soft reset and calibration cases.
module tb_weights;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 16;
  parameter int unsigned N_BEAM = N_ANT / 4;
  parameter bit TRX_EN = 1'b0;

  localparam int unsigned N_COL = N_ANT / 2;
  localparam int unsigned SLOT_CYCLES = 300;
  localparam int unsigned JOB_OFFSET = 20;  // cycles into the slot after the occasion before jobs start
  localparam int unsigned DL_ADVANCE = 60;  // DL boundary this many cycles ahead of the UL one
  localparam int unsigned DL_START = SLOT_CYCLES - DL_ADVANCE;
  localparam int unsigned COMMIT_SPACING = 8;  // leading boundaries between commits
  localparam logic [CPX_W-1:0] CAL_ONE = 32'h0000_4000;

  typedef logic [CPX_W-1:0] cpx_t;

  typedef struct {
    cm_dir_e                dir;
    int unsigned            slot;
    longint unsigned        cycle;       // also live for every read from this cycle on (0 for none)
    bit                     cycle_only;  // applies by its cycle only, whatever the read's slot
    logic [SUBBAND_MAX-1:0] mask;
    int unsigned            set_id;
  } activation_t;

  typedef struct {
    int unsigned slot;  // occasion slot, also the set's identity
    int unsigned d_delay;
    logic [SUBBAND_MAX-1:0] keep;
    int unsigned hold_slot;  // complete no earlier than this slot (0 for at once)
    int unsigned hold_cycle;  // and no earlier than this cycle of it
    bit reset_after;  // soft reset once the set is complete
    bit at_boundary;  // complete exactly in the cycle of the hold slot's UL pulse
    bit at_dl_boundary;  // complete exactly in the cycle of the hold slot's DL pulse
    int unsigned start_slot;  // first job no earlier than this slot (0 for the next one)
    int unsigned wait_slot;  // first bank wait no earlier than this slot (0 for at once)
    int unsigned wait_cycle;  // and no earlier than this cycle of it
  } occasion_t;

  typedef struct {
    int unsigned         subband;
    int unsigned         antenna;
    cpx_t                data;
    logic [CPX_W/8-1:0]  strobe;
  } cal_write_t;

  typedef struct {
    bit          valid;
    cm_dir_e     dir;
    int unsigned subband;
    int unsigned slot;
    logic        half;
    int unsigned set_id;
    cpx_t        cal[N_COL];
  } read_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                              ctl_all_enable;
  logic                                              ctl_all_soft_reset;
  logic                                              sel_ws_wr_valid;
  logic      [  SUBBAND_W-1:0]                       sel_ws_wr_subband;
  logic                                              sel_ws_wr_bank;
  logic      [            3:0]                       sel_ws_wr_beam;
  logic      [      N_ANT-1:0][CPX_W-1:0]            sel_ws_wr_weights;
  logic                                              ctl_ws_cal_wr_valid;
  logic      [            5:0]                       ctl_ws_cal_antenna;
  logic      [  SUBBAND_W-1:0]                       ctl_ws_cal_subband;
  logic      [      CPX_W-1:0]                       ctl_ws_cal_data;
  logic      [    CPX_W/8-1:0]                       ctl_ws_cal_strobe;
  logic                                              mac_ws_rd_valid;
  logic      [  SUBBAND_W-1:0]                       mac_ws_rd_subband;
  logic      [ ABS_SLOT_W-1:0]                       mac_ws_rd_abs_slot;
  logic                                              mac_ws_rd_half;
  cm_dir_e                                           mac_ws_rd_dir;
  logic      [     N_BEAM-1:0][N_COL-1:0][CPX_W-1:0] ws_mac_weight;
  logic      [      N_COL-1:0][CPX_W-1:0]            ws_mac_cal;
  logic                                              mac_ws_ul_idle;
  logic                                              mac_ws_dl_idle;
  logic                                              tim_ws_ul_slot_valid;
  logic      [ ABS_SLOT_W-1:0]                       tim_ws_ul_abs_slot;
  logic                                              tim_ws_dl_slot_start;
  logic      [ ABS_SLOT_W-1:0]                       tim_ws_dl_abs_slot;
  logic                                              tim_ws_epoch_commit;
  logic                                              tim_ws_epoch_retire;
  cm_epoch_t                                         tim_all_ul_epoch_next;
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
  logic                                              seq_ws_bank_wait;
  logic                                              ctl_all_ant_change;
  cm_alarm_t                                         ws_ctl_alarm;
  logic                                              ws_ctl_superseded;
  logic                                              ws_ctl_quiet;

  cm_weight_store #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
  ) u_ws (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .sel_ws_wr_valid      (sel_ws_wr_valid),
      .sel_ws_wr_subband    (sel_ws_wr_subband),
      .sel_ws_wr_bank       (sel_ws_wr_bank),
      .sel_ws_wr_beam       (sel_ws_wr_beam),
      .sel_ws_wr_weights    (sel_ws_wr_weights),
      .ctl_ws_cal_wr_valid  (ctl_ws_cal_wr_valid),
      .ctl_ws_cal_antenna   (ctl_ws_cal_antenna),
      .ctl_ws_cal_subband   (ctl_ws_cal_subband),
      .ctl_ws_cal_data      (ctl_ws_cal_data),
      .ctl_ws_cal_strobe    (ctl_ws_cal_strobe),
      .mac_ws_rd_valid      (mac_ws_rd_valid),
      .mac_ws_rd_subband    (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot   (mac_ws_rd_abs_slot),
      .mac_ws_rd_half       (mac_ws_rd_half),
      .mac_ws_rd_dir        (mac_ws_rd_dir),
      .ws_mac_weight        (ws_mac_weight),
      .ws_mac_cal           (ws_mac_cal),
      .mac_ws_ul_idle       (mac_ws_ul_idle),
      .mac_ws_dl_idle       (mac_ws_dl_idle),
      .tim_ws_ul_slot_valid (tim_ws_ul_slot_valid),
      .tim_ws_ul_abs_slot   (tim_ws_ul_abs_slot),
      .tim_ws_dl_slot_start (tim_ws_dl_slot_start),
      .tim_ws_dl_abs_slot   (tim_ws_dl_abs_slot),
      .tim_ws_epoch_commit  (tim_ws_epoch_commit),
      .tim_ws_epoch_retire  (tim_ws_epoch_retire),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .seq_ws_job_valid     (seq_ws_job_valid),
      .seq_ws_job_abs_slot  (seq_ws_job_abs_slot),
      .seq_ws_job_d_delay   (seq_ws_job_d_delay),
      .ws_seq_bank_free     (ws_seq_bank_free),
      .ws_seq_bank          (ws_seq_bank),
      .seq_ws_set_valid     (seq_ws_set_valid),
      .seq_ws_set_abs_slot  (seq_ws_set_abs_slot),
      .seq_ws_set_d_delay   (seq_ws_set_d_delay),
      .seq_ws_set_mask      (seq_ws_set_mask),
      .seq_ws_set_keep      (seq_ws_set_keep),
      .seq_ws_bank_wait     (seq_ws_bank_wait),
      .ctl_all_ant_change   (ctl_all_ant_change),
      .ws_ctl_alarm         (ws_ctl_alarm),
      .ws_ctl_superseded    (ws_ctl_superseded),
      .ws_ctl_quiet         (ws_ctl_quiet)
  );

  // EXPECTATIONS
  // Each scenario lists the slot at which each set must go live in each direction; the reads are
  // checked against it.
  activation_t activations[$];
  occasion_t occasions[$];
  int unsigned current_slot;
  int unsigned slot_cycle;
  int unsigned dl_slot;  // slot number of the DL timeline
  int unsigned dl_cycle;  // cycles since the last DL pulse
  longint unsigned cycle_count;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned dl_reads_checked;
  int unsigned alarms_seen;
  int unsigned alarms_expected;
  int unsigned superseded_seen;
  int unsigned superseded_expected;
  int unsigned first_write_slot[int unsigned];  // per set, slot of its first write

  function automatic cpx_t pattern(int unsigned set_id, int unsigned subband, int unsigned beam,
                                   int unsigned antenna);
    return {8'(set_id), 8'(subband), 8'(beam), 8'(antenna)};
  endfunction

  function automatic int unsigned expected_set(cm_dir_e dir, int unsigned slot,
                                               int unsigned subband, longint unsigned cycle);
    int unsigned set_id;
    int unsigned best_slot;
    set_id = 0;
    best_slot = 0;
    foreach (activations[i]) begin
      if (activations[i].dir == dir && activations[i].mask[subband] && activations[i].slot >= best_slot
          && ((activations[i].slot <= slot && !activations[i].cycle_only)
          || (activations[i].cycle != 0 && activations[i].cycle <= cycle))) begin
        set_id = activations[i].set_id;
        best_slot = activations[i].slot;
      end
    end
    return set_id;
  endfunction

  function automatic void expect_in(cm_dir_e dir, int unsigned slot, logic [SUBBAND_MAX-1:0] mask,
                                    int unsigned set_id, longint unsigned cycle = 0);
    activation_t activation;
    activation.dir    = dir;
    activation.slot   = slot;
    activation.cycle  = cycle;
    activation.cycle_only = 0;
    activation.mask   = mask;
    activation.set_id = set_id;
    activations.push_back(activation);
  endfunction

  // Every bank retired: reads requested from this cycle on are zero until a later slot's set.
  function automatic void expect_retired(int unsigned slot, longint unsigned cycle);
    activation_t activation;
    activation.slot       = slot;
    activation.cycle      = cycle;
    activation.cycle_only = 1;
    activation.mask       = '1;
    activation.set_id     = 0;
    activation.dir        = DIR_UL;
    activations.push_back(activation);
    activation.dir = DIR_DL;
    activations.push_back(activation);
  endfunction

  // A set that goes live in the same slot in both directions.
  function automatic void expect_live(int unsigned slot, logic [SUBBAND_MAX-1:0] mask,
                                      int unsigned set_id);
    expect_in(DIR_UL, slot, mask, set_id);
    expect_in(DIR_DL, slot, mask, set_id);
  endfunction

  function automatic void add_occasion(
      int unsigned slot, int unsigned d_delay, logic [SUBBAND_MAX-1:0] keep, int unsigned hold_slot,
      bit reset_after, bit at_boundary = 0, int unsigned start_slot = 0,
      int unsigned hold_cycle = 50, bit at_dl_boundary = 0, int unsigned wait_slot = 0,
      int unsigned wait_cycle = 0);
    occasion_t occasion;
    occasion.slot = slot;
    occasion.d_delay = d_delay;
    occasion.keep = keep;
    occasion.hold_slot = hold_slot;
    occasion.hold_cycle = hold_cycle;
    occasion.reset_after = reset_after;
    occasion.at_boundary = at_boundary;
    occasion.at_dl_boundary = at_dl_boundary;
    occasion.start_slot = start_slot;
    occasion.wait_slot = wait_slot;
    occasion.wait_cycle = wait_cycle;
    occasions.push_back(occasion);
  endfunction

  // SLOT TIMING
  // The DL timeline enters slot k + 1 DL_ADVANCE cycles before the UL timeline does. Two cycles
  // before each leading boundary the epoch is committed or retired, as the timing unit does.
  int unsigned leading_boundaries;  // since the last commit
  bit commit_wanted;
  int unsigned commits_seen;
  int unsigned retires_seen;
  int unsigned commit_percent;

  task automatic epoch_step();
    if (leading_boundaries >= COMMIT_SPACING && commit_wanted) begin
      tim_ws_epoch_commit              = 1'b1;
      tim_all_ul_epoch_next.first_slot = 16'(current_slot + 1);
      leading_boundaries               = 0;
      commit_wanted                    = 0;
    end else if (leading_boundaries >= COMMIT_SPACING) begin
      tim_ws_epoch_retire = 1'b1;
    end
  endtask

  task automatic dl_pulse(int unsigned slot);
    tim_ws_dl_slot_start = 1'b1;
    tim_ws_dl_abs_slot   = 16'(slot);
    dl_slot              = slot;
    dl_cycle             = 0;
  endtask

  int dl_inject;  // slot of an extra DL pulse, as a realignment gives (-1 for none)

  task automatic run_slots(int unsigned last_slot);
    while (current_slot < last_slot) begin
      @(negedge clk);
      tim_ws_dl_slot_start = 1'b0;
      tim_ws_epoch_commit  = 1'b0;
      tim_ws_epoch_retire  = 1'b0;
      dl_cycle++;
      if (dl_inject >= 0) begin
        dl_pulse(dl_inject);
        dl_inject = -1;
      end
      if (slot_cycle == SLOT_CYCLES - 1) begin
        slot_cycle = 0;
        current_slot++;
        tim_ws_ul_abs_slot   = 16'(current_slot);
        tim_ws_ul_slot_valid = 1'b1;
      end else begin
        slot_cycle++;
        tim_ws_ul_slot_valid = 1'b0;
      end
      if (TRX_EN && ctl_all_enable) begin
        if (slot_cycle == DL_START - 1) begin
          if ($urandom_range(0, 99) < commit_percent) commit_wanted = 1;
          epoch_step();
        end
        if (slot_cycle == DL_START) begin
          dl_pulse(current_slot + 1);
          leading_boundaries++;
        end
      end
    end
  endtask

  // READS
  // Most reads carry the current slot of their direction. For a few cycles after each boundary some
  // carry the previous slot, as vectors still in the ingress buffer would.
  int unsigned read_percent;
  bit hold_reads;
  bit new_read_seen[2];  // vectors are in order, so no older slot follows a read of the current one
  int unsigned read_slot_seen[2];
  int unsigned read_slot;  // slot of the request before it is cut to 16 bits
  bit read_is_dl;

  always @(negedge clk) begin
    cm_dir_e     dir;
    int unsigned now;
    int unsigned since;
    dir   = (TRX_EN && $urandom_range(0, 1) == 1) ? DIR_DL : DIR_UL;
    now   = (dir == DIR_DL) ? dl_slot : current_slot;
    since = (dir == DIR_DL) ? dl_cycle : slot_cycle;
    if (now != read_slot_seen[dir]) new_read_seen[dir] = 0;
    read_slot_seen[dir] = now;
    if (rst_n && !ctl_all_soft_reset && !hold_reads && current_slot > 0 && $urandom_range(
            0, 99
        ) < read_percent) begin
      int unsigned slot;
      slot = now;
      if (since < 6 && !new_read_seen[dir] && $urandom_range(0, 1) == 1) slot = now - 1;
      if (slot == now) new_read_seen[dir] = 1;
      mac_ws_rd_valid    <= 1'b1;
      mac_ws_rd_subband  <= 2'($urandom_range(0, 3));
      mac_ws_rd_abs_slot <= 16'(slot);
      mac_ws_rd_dir      <= dir;
      read_slot          <= slot;
      mac_ws_rd_half     <= 1'($urandom_range(0, 1));
      read_is_dl         <= dir == DIR_DL;
    end else begin
      mac_ws_rd_valid <= 1'b0;
      read_is_dl      <= 1'b0;
    end
  end

  bit busy_array;  // the array always holds a vector, so neither direction is ever idle

  assign mac_ws_ul_idle = !busy_array && !(mac_ws_rd_valid && !read_is_dl) && (slot_cycle > 8);
  assign mac_ws_dl_idle = !busy_array && !(mac_ws_rd_valid && read_is_dl) && (dl_cycle > 8);

  // CALIBRATION MODEL
  // Shadow, next and current tables kept apart from the design and moved by the same pulses.
  cpx_t model_shadow[SUBBAND_MAX][N_ANT];
  cpx_t model_next[SUBBAND_MAX][N_ANT];
  cpx_t model_cur[SUBBAND_MAX][N_ANT];
  int unsigned cal_reads_split;  // reads while the two tables of their subband differ
  int unsigned cal_entries_set;  // calibration entries compared that were not 1.0

  // Entries of the strobe case as its own writes leave them, with the mask of each rewrite and the reads
  // compared with them by that mask
  cpx_t        strobe_expected[SUBBAND_MAX][N_ANT];
  logic [3:0]  strobe_used[SUBBAND_MAX][N_ANT];
  bit          strobe_check;
  int unsigned strobe_reads[16];

  // A write of the entry byte by byte: lanes whose strobe is low keep their value
  function automatic cpx_t write_lanes(cpx_t entry, cpx_t data, logic [CPX_W/8-1:0] strobe);
    cpx_t result = entry;
    for (int lane = 0; lane < CPX_W / 8; lane++) begin
      if (strobe[lane]) result[8*lane+:8] = data[8*lane+:8];
    end
    return result;
  endfunction

  task automatic cal_reset();
    foreach (model_shadow[subband, antenna]) begin
      model_shadow[subband][antenna] = CAL_ONE;
      model_next[subband][antenna]   = CAL_ONE;
      model_cur[subband][antenna]    = CAL_ONE;
    end
  endtask

  function automatic bit slot_at_or_after(int unsigned slot, logic [ABS_SLOT_W-1:0] first);
    logic [ABS_SLOT_W-1:0] distance;
    distance = 16'(slot) - first;
    return distance < 16'h8000;
  endfunction

  // READ PIPELINE AND MODEL STEP
  read_t read_s1;
  read_t read_s2;

  always @(posedge clk) begin
    read_t request;
    cpx_t  shadow_before[SUBBAND_MAX][N_ANT];
    cpx_t  next_before  [SUBBAND_MAX][N_ANT];

    // compare the read issued two cycles ago
    if (read_s2.valid) begin
      for (int beam = 0; beam < N_BEAM; beam++) begin
        for (int col = 0; col < N_COL; col++) begin
          cpx_t expected;
          expected = (read_s2.set_id == 0) ? '0 :
              pattern(read_s2.set_id, read_s2.subband, beam, read_s2.half * N_COL + col);
          if (ws_mac_weight[beam][col] !== expected) begin
            $error(
                "slot %0d %s read of slot %0d subband %0d beam %0d col %0d: %h, expected set %0d (%h)",
                current_slot, read_s2.dir.name(), read_s2.slot, read_s2.subband, beam, col,
                ws_mac_weight[beam][col], read_s2.set_id, expected);
            errors++;
          end
        end
      end
      for (int col = 0; col < N_COL; col++) begin
        if (ws_mac_cal[col] !== read_s2.cal[col]) begin
          $error("slot %0d %s read of slot %0d subband %0d calibration col %0d: %h, expected %h",
                 current_slot, read_s2.dir.name(), read_s2.slot, read_s2.subband, col,
                 ws_mac_cal[col], read_s2.cal[col]);
          errors++;
        end
        if (read_s2.cal[col] != CAL_ONE) cal_entries_set++;
        if (strobe_check) begin
          int   antenna;
          cpx_t expected;
          antenna  = read_s2.half * N_COL + col;
          expected = TRX_EN ? strobe_expected[read_s2.subband][antenna] : CAL_ONE;
          if (ws_mac_cal[col] !== expected) begin
            $error("%s read of subband %0d: entry %0d rewritten with strobes %04b is %h, expected %h",
                   read_s2.dir.name(), read_s2.subband, antenna, strobe_used[read_s2.subband][antenna],
                   ws_mac_cal[col], expected);
            errors++;
          end
          strobe_reads[strobe_used[read_s2.subband][antenna]]++;
        end
      end
      reads_checked++;
      if (read_s2.dir == DIR_DL) dl_reads_checked++;
    end
    read_s2 = read_s1;

    // calibration tables, which the design shows a cycle after the epoch pulse
    if (rst_n) begin
      shadow_before = model_shadow;
      next_before   = model_next;
      if (ctl_ws_cal_wr_valid && ctl_ws_cal_antenna < N_ANT) begin
        model_shadow[ctl_ws_cal_subband][ctl_ws_cal_antenna] = write_lanes(
            model_shadow[ctl_ws_cal_subband][ctl_ws_cal_antenna], ctl_ws_cal_data, ctl_ws_cal_strobe);
      end
      if (!ctl_all_enable) begin
        model_next = shadow_before;
        model_cur  = shadow_before;
        tim_all_ul_epoch_next.first_slot <= '0;
      end else if (tim_ws_epoch_commit) begin
        model_next = shadow_before;
        model_cur  = next_before;
        commits_seen++;
      end else if (tim_ws_epoch_retire) begin
        model_cur = next_before;
        retires_seen++;
      end
    end

    // take the new request with its expected set and calibration row
    request.valid   = rst_n && mac_ws_rd_valid;
    request.dir     = TRX_EN ? mac_ws_rd_dir : DIR_UL;
    request.subband = mac_ws_rd_subband;
    request.slot    = read_slot;
    request.half    = mac_ws_rd_half;
    request.set_id  = expected_set(request.dir, read_slot, mac_ws_rd_subband, cycle_count);
    if (request.valid) begin
      bit use_next;
      bit split;
      use_next = slot_at_or_after(read_slot, tim_all_ul_epoch_next.first_slot);
      split = 0;
      for (int col = 0; col < N_COL; col++) begin
        int antenna;
        antenna = request.half * N_COL + col;
        if (!TRX_EN) request.cal[col] = CAL_ONE;
        else if (use_next) request.cal[col] = model_next[request.subband][antenna];
        else request.cal[col] = model_cur[request.subband][antenna];
        if (model_next[request.subband][antenna] != model_cur[request.subband][antenna]) split = 1;
      end
      if (split) cal_reads_split++;
    end
    read_s1 = request;

    cycle_count <= cycle_count + 1;
  end

  always @(negedge rst_n) cal_reset();

  // Random calibration writes in every cycle class, enabled or not, a third of them with random strobes.
  // Queued writes go first.
  int unsigned cal_write_percent;
  cal_write_t  cal_queue[$];

  always @(negedge clk) begin
    if (rst_n && cal_queue.size() != 0) begin
      cal_write_t write;
      write = cal_queue.pop_front();
      ctl_ws_cal_wr_valid <= 1'b1;
      ctl_ws_cal_antenna  <= 6'(write.antenna);
      ctl_ws_cal_subband  <= 2'(write.subband);
      ctl_ws_cal_data     <= write.data;
      ctl_ws_cal_strobe   <= write.strobe;
    end else if (rst_n && $urandom_range(0, 99) < cal_write_percent) begin
      ctl_ws_cal_wr_valid <= 1'b1;
      ctl_ws_cal_antenna  <= 6'($urandom_range(0, 63));
      ctl_ws_cal_subband  <= 2'($urandom_range(0, 3));
      ctl_ws_cal_data     <= $urandom;
      ctl_ws_cal_strobe   <= ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
    end else begin
      ctl_ws_cal_wr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ws_ctl_alarm.deadline) begin
      alarms_seen++;
      $display("deadline alarm in slot %0d", current_slot);
    end
    if (rst_n && ws_ctl_superseded) begin
      superseded_seen++;
      $display("set superseded in slot %0d cycle %0d", current_slot, slot_cycle);
      if (!ws_ctl_alarm.deadline) begin
        $error("superseded set without a deadline pulse");
        errors++;
      end
    end
  end

  // SEQUENCER
  longint unsigned reset_cycle;  // first cycle of the last soft reset
  int reset_ul_pulse;  // slot of a UL pulse in that cycle (-1 for none)
  int reset_dl_pulse;

  task automatic soft_reset();
    hold_reads = 1;
    @(negedge clk);
    ctl_all_soft_reset = 1'b1;
    @(posedge clk);
    reset_cycle = cycle_count;
    reset_ul_pulse = tim_ws_ul_slot_valid ? int'(tim_ws_ul_abs_slot) : -1;
    reset_dl_pulse = tim_ws_dl_slot_start ? int'(tim_ws_dl_abs_slot) : -1;
    @(negedge clk);
    @(negedge clk);
    if (!ws_ctl_quiet) begin
      $error("weight store not quiet in soft reset");
      errors++;
    end
    ctl_all_soft_reset = 1'b0;
    hold_reads = 0;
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
    while (current_slot < occasion.wait_slot ||
           (current_slot == occasion.wait_slot && slot_cycle < occasion.wait_cycle)) begin
      @(negedge clk);
    end
    for (int subband = 0; subband < SUBBAND_MAX; subband++) begin
      if (occasion.keep[subband]) continue;
      seq_ws_bank_wait = 1'b1;
      while (!ws_seq_bank_free[subband]) @(negedge clk);
      seq_ws_bank_wait = 1'b0;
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
    end else if (occasion.at_dl_boundary) begin
      do @(posedge tim_ws_dl_slot_start); while (tim_ws_dl_abs_slot != 16'(occasion.hold_slot));
    end else begin
      while (current_slot < occasion.hold_slot ||
             (occasion.hold_slot != 0 && slot_cycle < occasion.hold_cycle)) begin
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

  // Soft reset whose first cycle carries the boundary pulse into a slot in one direction
  task automatic soft_reset_on_pulse(cm_dir_e dir, int unsigned slot);
    int unsigned pulse_cycle;
    pulse_cycle = (dir == DIR_DL) ? DL_START - 1 : SLOT_CYCLES - 1;
    do @(posedge clk); while (!(current_slot + 1 == slot && slot_cycle == pulse_cycle));
    soft_reset();
    if (((dir == DIR_DL) ? reset_dl_pulse : reset_ul_pulse) != int'(slot)) begin
      $error("soft reset missed the %s pulse of slot %0d", dir.name(), slot);
      errors++;
    end
  endtask

  task automatic run_sequencer();
    while (occasions.size() != 0) run_occasion(occasions.pop_front());
  endtask

  task automatic wait_until(int unsigned slot, int unsigned cycle);
    while (current_slot < slot || (current_slot == slot && slot_cycle < cycle)) @(negedge clk);
  endtask

  task automatic check_alarms(string scenario);
    if (alarms_seen != alarms_expected) begin
      $error("%s: %0d deadline alarms, expected %0d", scenario, alarms_seen, alarms_expected);
      errors++;
    end
    if (superseded_seen != superseded_expected) begin
      $error("%s: %0d sets superseded, expected %0d", scenario, superseded_seen,
             superseded_expected);
      errors++;
    end
    $display("%s done at slot %0d: %0d reads checked, %0d alarms", scenario, current_slot,
             reads_checked, alarms_seen);
  endtask

  // RELEASE OF THE OLD BANK
  // After each boundary that switches a set, the old bank of that direction is released by the first
  // read request of the new slot or later, or by an idle array, and ws_seq_bank_free rises in the next
  // cycle once every direction has released it. Checked while release_check is set.
  bit release_check;
  bit release_wait[2];  // a switch of this direction waits for its release
  int unsigned switch_slot[2];
  logic [SUBBAND_MAX-1:0] switch_mask;
  bit free_pending;  // the UL switch is seen and its banks are not yet due
  longint unsigned free_due;  // cycle in which the switched subbands must be free (0 for none)
  int unsigned releases_checked;

  function automatic bit switches_at(cm_dir_e dir, int unsigned slot);
    foreach (activations[i]) begin
      if (activations[i].dir == dir && activations[i].slot == slot && activations[i].cycle == 0)
        return 1;
    end
    return 0;
  endfunction

  function automatic logic [SUBBAND_MAX-1:0] switched_subbands(cm_dir_e dir, int unsigned slot);
    foreach (activations[i]) begin
      if (activations[i].dir == dir && activations[i].slot == slot && activations[i].cycle == 0) begin
        return activations[i].mask;
      end
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !release_check) begin
      release_wait = '{default: 0};
      free_pending = 0;
      free_due = 0;
    end else begin
      bit idle[2];
      idle[DIR_UL] = mac_ws_ul_idle;
      idle[DIR_DL] = mac_ws_dl_idle;

      // the cycle in which the bank must be free
      if (free_due != 0 && cycle_count == free_due) begin
        if ((ws_seq_bank_free & switch_mask) != switch_mask) begin
          $error(
              "slot %0d: old banks of subbands %b not free in the cycle after their release (%b)",
              current_slot, switch_mask, ws_seq_bank_free);
          errors++;

          // The next job waits for these banks, so every later read would fail as well
          finish_test(0);
        end
        releases_checked++;
        free_due = 0;
      end

      // releases by a request of the switch slot or later, or by an idle array
      for (int dir = 0; dir < (TRX_EN ? 2 : 1); dir++) begin
        bit request_new;
        request_new = mac_ws_rd_valid && (read_is_dl == (dir == DIR_DL)) && read_slot >= switch_slot[dir];
        if (release_wait[dir] && (request_new || idle[dir])) release_wait[dir] = 0;
      end
      if (free_pending && !release_wait[DIR_UL] && !release_wait[DIR_DL]) begin
        free_due     = cycle_count + 1;
        free_pending = 0;
      end

      // switches, seen in the cycle of the boundary pulse
      if (tim_ws_ul_slot_valid && switches_at(DIR_UL, tim_ws_ul_abs_slot)) begin
        release_wait[DIR_UL] = 1;
        switch_slot[DIR_UL]  = tim_ws_ul_abs_slot;
        switch_mask          = switched_subbands(DIR_UL, tim_ws_ul_abs_slot);
        free_pending         = 1;
      end
      if (TRX_EN && tim_ws_dl_slot_start && switches_at(DIR_DL, tim_ws_dl_abs_slot)) begin
        release_wait[DIR_DL] = 1;
        switch_slot[DIR_DL]  = tim_ws_dl_abs_slot;
      end
    end
  end

  // WATCHDOG
  // A lost handshake or a bank that is never freed would otherwise hang the run.
  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // CALIBRATION WRITES WITH BYTE STROBES
  // Every entry is written whole and then rewritten with some lanes only, and the reads of the committed
  // tables are compared with the bench's own merge. The masks 0x0, 0x1, 0x3, 0x8 and 0xC fall in every group
  // of eight antennas, so that every half row holds each of them. A UL build must still read 1.0.
  function automatic bit strobe_tables_committed();
    foreach (strobe_expected[subband, antenna]) begin
      if (model_next[subband][antenna] != strobe_expected[subband][antenna] ||
          model_cur[subband][antenna] != strobe_expected[subband][antenna]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic strobe_case();
    logic [3:0]  chosen[5] = '{4'h0, 4'h1, 4'h3, 4'h8, 4'hC};
    int unsigned write_percent;
    int unsigned slots;
    int unsigned random_masks;

    write_percent = cal_write_percent;
    cal_write_percent = 0;
    foreach (strobe_expected[subband, antenna]) begin
      cal_write_t write;
      write.subband = subband;
      write.antenna = antenna;
      write.data    = $urandom;
      write.strobe  = 4'hF;
      strobe_expected[subband][antenna] = write.data;
      cal_queue.push_back(write);
    end
    foreach (strobe_expected[subband, antenna]) begin
      cal_write_t write;
      write.subband = subband;
      write.antenna = antenna;
      write.data    = $urandom;
      write.strobe  = (antenna % 8 < 5) ? chosen[antenna%8] : 4'($urandom);
      strobe_used[subband][antenna] = write.strobe;
      strobe_expected[subband][antenna] = write_lanes(strobe_expected[subband][antenna], write.data,
                                                      write.strobe);
      cal_queue.push_back(write);
    end
    while (cal_queue.size() != 0) @(negedge clk);
    @(negedge clk);

    // A commit, then a retire or a second commit, so both epoch tables hold the rewritten entries
    slots = 0;
    while (TRX_EN && !strobe_tables_committed() && slots < 40) begin
      commit_wanted = 1;
      run_slots(current_slot + 1);
      slots++;
    end
    if (TRX_EN && !strobe_tables_committed()) begin
      $error("rewritten calibration entries not committed within %0d slots", slots);
      errors++;
    end

    strobe_reads = '{default: 0};
    strobe_check = 1;
    run_slots(current_slot + 3);
    strobe_check = 0;
    foreach (chosen[index]) begin
      if (strobe_reads[chosen[index]] == 0) begin
        $error("no entry rewritten with strobes %04b read back", chosen[index]);
        errors++;
      end
    end
    random_masks = 0;
    foreach (strobe_reads[mask]) begin
      if (!(mask inside {4'h0, 4'h1, 4'h3, 4'h8, 4'hC}) && strobe_reads[mask] != 0) random_masks++;
    end
    if (random_masks < 4) begin
      $error("entries of only %0d other masks read back", random_masks);
      errors++;
    end
    $display("byte strobes: %0d entries read back, %0d of mask 0x0, %0d other masks", strobe_reads.sum(),
             strobe_reads[0], random_masks);
    cal_write_percent = write_percent;
  endtask

  // RESULT
  task automatic finish_test(bit calibration_run);
    if (reads_checked == 0) begin
      $error("no read compared");
      errors++;
    end
    if (TRX_EN && calibration_run && (dl_reads_checked == 0 || commits_seen < 3 || retires_seen == 0 ||
                                      cal_reads_split == 0 || cal_entries_set == 0)) begin
      $error(
          "calibration not exercised: %0d DL reads, %0d commits, %0d retires, %0d split reads, %0d entries set",
          dl_reads_checked, commits_seen, retires_seen, cal_reads_split, cal_entries_set);
      errors++;
    end
    $display("%0d reads compared (%0d DL), %0d alarms, %0d commits, %0d split reads, %0d errors",
             reads_checked, dl_reads_checked, alarms_seen, commits_seen, cal_reads_split, errors);
    if (errors == 0) $display("TEST PASSED tb_weights checks=%0d", reads_checked);
    else begin
      $display("TEST FAILED tb_weights errors=%0d", errors);
      $fatal(1, "FAIL");
    end
    $finish;
  endtask

  // SCENARIOS
  initial begin
    errors = 0;
    read_percent = 40;
    hold_reads = 0;
    reads_checked = 0;
    dl_reads_checked = 0;
    alarms_seen = 0;
    alarms_expected = 0;
    superseded_seen = 0;
    superseded_expected = 0;
    current_slot = 0;
    slot_cycle = 0;
    dl_slot = 0;
    dl_cycle = 0;
    cycle_count = 0;
    dl_inject = -1;
    leading_boundaries = COMMIT_SPACING;
    commit_wanted = 0;
    commits_seen = 0;
    retires_seen = 0;
    commit_percent = 15;
    cal_write_percent = TRX_EN ? 5 : 0;
    cal_reads_split = 0;
    cal_entries_set = 0;
    busy_array = 0;
    release_check = 0;
    releases_checked = 0;
    read_s1.valid = 0;
    read_s2.valid = 0;
    cal_reset();
    rst_n = 1'b0;
    ctl_all_enable = 1'b0;
    ctl_all_soft_reset = 1'b0;
    sel_ws_wr_valid = 1'b0;
    sel_ws_wr_subband = '0;
    sel_ws_wr_bank = 1'b0;
    sel_ws_wr_beam = '0;
    sel_ws_wr_weights = '0;
    ctl_ws_cal_wr_valid = 1'b0;
    ctl_ws_cal_antenna = '0;
    ctl_ws_cal_subband = '0;
    ctl_ws_cal_data = '0;
    ctl_ws_cal_strobe = '0;
    strobe_check = 0;
    mac_ws_rd_valid = 1'b0;
    mac_ws_rd_dir = DIR_UL;
    tim_ws_ul_slot_valid = 1'b0;
    tim_ws_ul_abs_slot = '0;
    tim_ws_dl_slot_start = 1'b0;
    tim_ws_dl_abs_slot = '0;
    tim_ws_epoch_commit = 1'b0;
    tim_ws_epoch_retire = 1'b0;
    tim_all_ul_epoch_next = '0;
    seq_ws_job_valid = 1'b0;
    seq_ws_job_abs_slot = '0;
    seq_ws_job_d_delay = '0;
    seq_ws_set_valid = 1'b0;
    seq_ws_set_abs_slot = '0;
    seq_ws_set_d_delay = '0;
    seq_ws_set_mask = '0;
    seq_ws_set_keep = '0;
    seq_ws_bank_wait = 1'b0;
    ctl_all_ant_change = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // While disabled the calibration tables follow the shadow table.
    repeat (40) @(negedge clk);
    ctl_all_enable = 1'b1;

    // With the array never idle only reads of the new slot release the old banks, and sounding in
    // every slot at D = 2 must still keep up.
    if ($test$plusargs("busy_array")) begin
      busy_array = 1;
      read_percent = 100;
      release_check = 1;
      for (int unsigned slot = 10; slot < 20; slot++) begin
        add_occasion(slot, 2, '0, 0, 0);
        expect_live(slot + 2, '1, slot);
      end
      fork
        run_slots(23);
        run_sequencer();
      join
      check_alarms("every slot, D = 2, array never idle");
      if (releases_checked != 10) begin
        $error("%0d bank releases checked, expected 10", releases_checked);
        errors++;
      end
      finish_test(0);
    end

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

    // D = 4 with an occasion every two slots: the next set waits for the pending bank until the
    // older set is live in every direction.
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

    // A set completed in the very cycle of its UL go-live pulse is late by one slot.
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

    if (TRX_EN) begin
      // Complete in the cycle of the DL go-live pulse: late for DL, which is judged first, so late
      // in both directions, although the UL boundary of that slot comes later.
      add_occasion(150, 2, '0, 152, 0, 0, 0, 50, 1);
      expect_live(153, '1, 150);
      alarms_expected++;
      fork
        run_slots(155);
        run_sequencer();
      join
      check_alarms("complete on the DL boundary");

      // Live in DL only, then a soft reset: UL follows at once, and later sets are on time.
      add_occasion(160, 2, '0, 0, 0);
      add_occasion(163, 2, '0, 0, 0);
      add_occasion(164, 2, '0, 0, 0);
      expect_live(162, '1, 160);
      expect_live(165, '1, 163);
      expect_live(166, '1, 164);
      fork
        run_slots(168);
        run_sequencer();
        begin
          wait_until(161, DL_START + 20);
          soft_reset();
          expect_in(DIR_UL, 162, '1, 160, reset_cycle + 1);
        end
      join
      check_alarms("soft reset between DL and UL activation");

      // Late for DL only, so not live for UL at its UL go-live pulse, then a soft reset: the set is
      // live nowhere and is abandoned.
      add_occasion(170, 2, '0, 171, 0, 0, 0, DL_START + 10);
      add_occasion(174, 2, '0, 0, 0);
      expect_live(176, '1, 174);
      alarms_expected++;
      fork
        run_slots(178);
        run_sequencer();
        begin
          wait_until(172, 100);
          soft_reset();
        end
      join
      check_alarms("soft reset after the UL boundary of a set late for DL");

      // A realignment moves the DL timeline back to a slot it had entered and forward again. The
      // repeated numbers are no boundaries, so DL vectors of the older slot keep the old set.
      add_occasion(180, 2, '0, 0, 0);
      expect_live(182, '1, 180);
      fork
        run_slots(184);
        run_sequencer();
        begin
          wait_until(181, DL_START + 10);
          dl_inject = 181;
          wait_until(181, DL_START + 40);
          dl_inject = 182;
        end
      join
      check_alarms("DL boundary to a slot already entered");

      // A soft reset whose first cycle carries the DL go-live pulse: DL goes live at that pulse and
      // UL catches up at once, so the next set is on time in both directions.
      add_occasion(190, 2, '0, 0, 0);
      add_occasion(193, 2, '0, 0, 0);
      expect_in(DIR_DL, 192, '1, 190);
      expect_live(195, '1, 193);
      fork
        run_slots(197);
        run_sequencer();
        begin
          soft_reset_on_pulse(DIR_DL, 192);
          expect_in(DIR_UL, 192, '1, 190, reset_cycle + 1);
        end
      join
      check_alarms("soft reset on the DL go-live pulse");

      // A set late for DL, with a soft reset on its UL go-live pulse: UL does not take a set that DL
      // has not taken, so the set is abandoned.
      add_occasion(200, 2, '0, 201, 0, 0, 0, DL_START + 10);
      add_occasion(203, 2, '0, 0, 0);
      expect_live(205, '1, 203);
      alarms_expected++;
      fork
        run_slots(207);
        run_sequencer();
        soft_reset_on_pulse(DIR_UL, 202);
      join
      check_alarms("soft reset on the UL go-live pulse of a set late for DL");

      // Late for DL only with sounding in every slot: the next job supersedes it, and the UL
      // vectors of its go-live slot keep the previous set.
      add_occasion(210, 2, '0, 0, 0);
      add_occasion(211, 2, '0, 212, 0, 0, 0, DL_START + 10);
      add_occasion(212, 2, '0, 0, 0);
      add_occasion(213, 2, '0, 0, 0);
      expect_live(212, '1, 210);
      expect_live(214, '1, 212);
      expect_live(215, '1, 213);
      alarms_expected += 2;
      superseded_expected++;
      fork
        run_slots(217);
        run_sequencer();
      join
      check_alarms("set late for DL only superseded");

      // Late for DL only with no job after it: live in both directions one slot late.
      add_occasion(220, 2, '0, 221, 0, 0, 0, DL_START + 10);
      expect_live(223, '1, 220);
      alarms_expected++;
      fork
        run_slots(225);
        run_sequencer();
      join
      check_alarms("set late for DL only, no later job");

    end

    // A soft reset whose first cycle carries the UL go-live pulse still takes the activation, and
    // the next set is on time. In TRX64 the set is already live for DL.
    add_occasion(230, 2, '0, 0, 0);
    add_occasion(233, 2, '0, 0, 0);
    expect_live(232, '1, 230);
    expect_live(235, '1, 233);
    fork
      run_slots(237);
      run_sequencer();
      soft_reset_on_pulse(DIR_UL, 232);
    join
    check_alarms("soft reset on the UL go-live pulse");

    // Sounding in every slot with one late set: the first job of the next occasion supersedes it,
    // although the set keeps the subband that job waits for, and every later set is on time.
    add_occasion(260, 2, '0, 0, 0);
    add_occasion(261, 2, 4'b0001, 263, 0);
    add_occasion(262, 2, '0, 0, 0);
    add_occasion(263, 2, '0, 0, 0);
    expect_live(262, '1, 260);
    expect_live(264, '1, 262);
    expect_live(265, '1, 263);
    alarms_expected += 2;
    superseded_expected++;
    fork
      run_slots(267);
      run_sequencer();
    join
    check_alarms("late set superseded");

    // A late set with a job that needs no bank after it is not superseded and goes live one slot
    // late, before the job of the following occasion writes.
    add_occasion(270, 2, '0, 272, 0);
    add_occasion(271, 2, '1, 0, 0);
    expect_live(273, '1, 270);
    alarms_expected++;
    fork
      run_slots(275);
      run_sequencer();
    join
    check_alarms("late set, next set without energy");

    // An antenna count change while disabled retires every bank and abandons the pending set. Every
    // beam is zero until the next set goes live, and a subband that set keeps stays zero.
    add_occasion(280, 2, '0, 0, 0);
    add_occasion(290, 4, '0, 0, 0);
    add_occasion(293, 2, 4'b0100, 0, 0);
    expect_live(282, '1, 280);
    expect_live(295, 4'b1011, 293);
    fork
      run_slots(298);
      run_sequencer();
      begin
        wait_until(292, 100);
        ctl_all_enable = 1'b0;
        repeat (3) @(negedge clk);
        ctl_all_ant_change = 1'b1;
        @(posedge clk);
        expect_retired(current_slot, cycle_count + 1);
        @(negedge clk);
        ctl_all_ant_change = 1'b0;
        repeat (3) @(negedge clk);
        ctl_all_enable = 1'b1;
      end
    join
    check_alarms("antenna count change");

    if (TRX_EN) begin
      // A late set live for DL only is never superseded: a job that waits between its DL and UL
      // boundaries waits for the UL one, and its own set is then late.
      add_occasion(300, 2, '0, 302, 0);
      add_occasion(301, 2, '0, 0, 0, 0, 0, 50, 0, 302, DL_START + 20);
      expect_live(303, '1, 300);
      expect_live(304, '1, 301);
      alarms_expected += 2;
      fork
        run_slots(306);
        run_sequencer();
      join
      check_alarms("late set live for DL only");
    end

    // The absolute slot number wraps from 65535 to 0 while sets wait and go live. The block is
    // disabled for a moment first, as a restart of the slot count needs.
    ctl_all_enable = 1'b0;
    repeat (2) @(negedge clk);
    current_slot = 65528;
    dl_slot = current_slot;
    slot_cycle = 0;
    ctl_all_enable = 1'b1;
    add_occasion(65531, 2, '0, 0, 0);
    add_occasion(65534, 4, '0, 0, 0);
    expect_live(65533, '1, 65531);
    expect_live(65538, '1, 65534);
    fork
      run_slots(65541);
      run_sequencer();
    join
    check_alarms("slot number wrap");

    strobe_case();
    check_alarms("calibration writes with byte strobes");

    finish_test(1);
  end

endmodule
