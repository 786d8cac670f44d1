// Double-buffered weight banks with in-band activation per direction, and the calibration tables.
module cm_weight_store
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned N_BEAM = 16,
    parameter bit TRX_EN = 1'b0,
    localparam int unsigned N_COL = N_ANT / 2,
    localparam int unsigned BEAM_W = 4,
    localparam int unsigned BEAM_INDEX_W = $clog2(N_BEAM),
    localparam int unsigned N_DIR = TRX_EN ? 2 : 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              ctl_all_enable,
    input  logic                                              ctl_all_soft_reset,
    // SELECTOR WRITES
    input  logic                                              sel_ws_wr_valid,
    input  logic      [  SUBBAND_W-1:0]                       sel_ws_wr_subband,
    input  logic                                              sel_ws_wr_bank,
    input  logic      [     BEAM_W-1:0]                       sel_ws_wr_beam,
    input  logic      [      N_ANT-1:0][CPX_W-1:0]            sel_ws_wr_weights,
    // CALIBRATION WRITES
    input  logic                                              ctl_ws_cal_wr_valid,
    input  logic      [            5:0]                       ctl_ws_cal_antenna,
    input  logic      [  SUBBAND_W-1:0]                       ctl_ws_cal_subband,
    input  logic      [      CPX_W-1:0]                       ctl_ws_cal_data,
    input  logic      [    CPX_W/8-1:0]                       ctl_ws_cal_strobe,
    // MAC READS
    input  logic                                              mac_ws_rd_valid,
    input  logic      [  SUBBAND_W-1:0]                       mac_ws_rd_subband,
    input  logic      [ ABS_SLOT_W-1:0]                       mac_ws_rd_abs_slot,
    input  logic                                              mac_ws_rd_half,
    input  cm_dir_e                                           mac_ws_rd_dir,
    output logic      [     N_BEAM-1:0][N_COL-1:0][CPX_W-1:0] ws_mac_weight,
    output logic      [      N_COL-1:0][CPX_W-1:0]            ws_mac_cal,
    input  logic                                              mac_ws_ul_idle,
    input  logic                                              mac_ws_dl_idle,
    // SLOT BOUNDARIES AND EPOCHS
    input  logic                                              tim_ws_ul_slot_valid,
    input  logic      [ ABS_SLOT_W-1:0]                       tim_ws_ul_abs_slot,
    input  logic                                              tim_ws_dl_slot_start,
    input  logic      [ ABS_SLOT_W-1:0]                       tim_ws_dl_abs_slot,
    input  logic                                              tim_ws_epoch_commit,
    input  logic                                              tim_ws_epoch_retire,
    input  cm_epoch_t                                         tim_all_ul_epoch_next,
    // JOB SEQUENCER
    input  logic                                              seq_ws_job_valid,
    input  logic      [ ABS_SLOT_W-1:0]                       seq_ws_job_abs_slot,
    input  logic      [            2:0]                       seq_ws_job_d_delay,
    output logic      [SUBBAND_MAX-1:0]                       ws_seq_bank_free,
    output logic      [SUBBAND_MAX-1:0]                       ws_seq_bank,
    input  logic                                              seq_ws_set_valid,
    input  logic      [ ABS_SLOT_W-1:0]                       seq_ws_set_abs_slot,
    input  logic      [            2:0]                       seq_ws_set_d_delay,
    input  logic      [SUBBAND_MAX-1:0]                       seq_ws_set_mask,
    input  logic      [SUBBAND_MAX-1:0]                       seq_ws_set_keep,
    input  logic                                              seq_ws_bank_wait,
    // CONTROL
    input  logic                                              ctl_all_ant_change,
    output cm_alarm_t                                         ws_ctl_alarm,
    output logic                                              ws_ctl_superseded,
    output logic                                              ws_ctl_quiet
);

  localparam int unsigned LEAD = N_DIR - 1;  // DL leads in TRX
  localparam logic [CPX_W-1:0] CAL_ONE = CPX_W'(32'h0000_4000);  // 1.0 + j0 in Q2.14

  // BANK STORAGE
  // Packed flops with one write enable per beam row, so that no tool takes the banks for a RAM.
  logic [SUBBAND_MAX-1:0][1:0][N_BEAM-1:0][1:0][N_COL-1:0][CPX_W-1:0] bank_q;
  logic [SUBBAND_MAX-1:0][1:0] loaded;  // bank written at least once
  logic write_beam_ok;
  logic [BEAM_INDEX_W-1:0] write_beam;

  if (N_BEAM < (1 << BEAM_W)) begin : g_beam_check
    assign write_beam_ok = (sel_ws_wr_beam < BEAM_W'(N_BEAM));
  end else begin : g_beam_full
    assign write_beam_ok = 1'b1;
  end

  assign write_beam = BEAM_INDEX_W'(sel_ws_wr_beam);

  for (genvar subband = 0; subband < SUBBAND_MAX; subband++) begin : g_subband
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      for (genvar beam = 0; beam < N_BEAM; beam++) begin : g_beam
        logic row_write;

        assign row_write = sel_ws_wr_valid && write_beam_ok && sel_ws_wr_subband == SUBBAND_W'(subband)
            && sel_ws_wr_bank == 1'(bank) && write_beam == BEAM_INDEX_W'(beam);

        always_ff @(posedge clk) begin
          if (row_write) begin
            bank_q[subband][bank][beam][0] <= sel_ws_wr_weights[N_COL-1:0];
            bank_q[subband][bank][beam][1] <= sel_ws_wr_weights[N_ANT-1:N_COL];
          end
        end
      end
    end
  end

  // An antenna count change retires every bank, so each reads zero until its next write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
    end else if (ctl_all_ant_change) begin
      loaded <= '0;
    end else if (sel_ws_wr_valid) begin
      loaded[sel_ws_wr_subband][sel_ws_wr_bank] <= 1'b1;
    end
  end

  // SLOT BOUNDARIES
  // A realignment can move the DL timeline back to a slot number it has already entered. Only a DL
  // boundary to a number after the last one counted is taken, so a repeated number changes nothing.
  logic [N_DIR-1:0]                 boundary;
  logic [N_DIR-1:0][ABS_SLOT_W-1:0] boundary_slot;
  logic [N_DIR-1:0][ABS_SLOT_W-1:0] last_slot;
  logic [N_DIR-1:0]                 idle;

  assign boundary[0]      = tim_ws_ul_slot_valid;
  assign boundary_slot[0] = tim_ws_ul_abs_slot;
  assign idle[0]          = mac_ws_ul_idle;

  if (TRX_EN) begin : g_dl_boundary
    logic dl_seen;
    logic dl_after;

    assign dl_after = tim_ws_dl_abs_slot != last_slot[1] && slot_reached(
        tim_ws_dl_abs_slot, last_slot[1]
    );
    assign boundary[1] = tim_ws_dl_slot_start && (!dl_seen || dl_after);
    assign boundary_slot[1] = tim_ws_dl_abs_slot;
    assign idle[1] = mac_ws_dl_idle;

    // Absolute slots restart from 0 when the block is enabled.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dl_seen <= 1'b0;
      end else if (!ctl_all_enable) begin
        dl_seen <= 1'b0;
      end else if (boundary[1]) begin
        dl_seen <= 1'b1;
      end
    end
  end

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_last_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_slot[dir] <= '0;
      end else if (boundary[dir]) begin
        last_slot[dir] <= boundary_slot[dir];
      end
    end
  end

  // POINTERS AND SWITCH RECORDS
  logic [N_DIR-1:0][SUBBAND_MAX-1:0] active;
  logic [N_DIR-1:0] switch_valid;
  logic [N_DIR-1:0][ABS_SLOT_W-1:0] switch_slot;
  logic [N_DIR-1:0][SUBBAND_MAX-1:0] switch_mask;
  logic [N_DIR-1:0] released;

  // SET STATE
  logic build_valid;
  logic [ABS_SLOT_W-1:0] build_go_live;
  logic build_alarmed;
  logic pend_valid;
  logic [ABS_SLOT_W-1:0] pend_go_live;
  logic [SUBBAND_MAX-1:0] pend_mask;
  logic pend_late;  // pending set missed its go-live slot
  logic [N_DIR-1:0] pend_live;  // pending set already live in that direction

  logic set_flush;
  logic supersede;
  logic [N_DIR-1:0] due;
  logic [N_DIR-1:0] go_live;
  logic [N_DIR-1:0] catch_up;
  logic [N_DIR-1:0] read_new;
  logic live_everywhere;
  logic boundary_late;
  logic [ABS_SLOT_W-1:0] job_go_live;
  logic job_late_at_boundary;
  logic job_late_between;
  logic job_late;
  cm_dir_e read_dir;

  assign read_dir  = TRX_EN ? mac_ws_rd_dir : DIR_UL;
  assign set_flush = ctl_all_soft_reset || ctl_all_ant_change;

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_due
    assign due[dir] = boundary[dir] && pend_valid && !pend_live[dir] && slot_reached(
        boundary_slot[dir], pend_go_live
    );
  end

  // UL takes a set only once DL has it. A set late for DL alone would otherwise hold the UL bank
  // while the next job waits for the DL boundary, and every later set would miss DL in turn.
  assign go_live[LEAD] = due[LEAD];

  if (TRX_EN) begin : g_trail
    assign go_live[0] = due[0] && (pend_live[LEAD] || due[LEAD]);
  end

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_decide
    // A soft reset takes the activation of a boundary in its first cycle before it looks at the
    // set, so a set that is then live in one direction only is made live in the other.
    assign catch_up[dir] = set_flush && pend_valid && !pend_live[dir] && !go_live[dir]
        && (pend_live | go_live) != '0;

    assign read_new[dir] = mac_ws_rd_valid && read_dir == cm_dir_e'(dir) && slot_reached(
        mac_ws_rd_abs_slot, switch_slot[dir]
    );
  end

  assign live_everywhere = pend_valid && (pend_live | go_live) == '1;

  // The deadline is judged on the leading direction, whose boundary comes first.
  assign boundary_late = boundary[LEAD] && build_valid && !build_alarmed && slot_reached(
      boundary_slot[LEAD], build_go_live
  );

  // A job start is late against the slot of a boundary in the same cycle, else against the last one.
  // Both comparisons run beside the DL boundary check, which only picks between them.
  assign job_go_live = seq_ws_job_abs_slot + ABS_SLOT_W'(seq_ws_job_d_delay);
  assign job_late_at_boundary = slot_reached(boundary_slot[LEAD], job_go_live);
  assign job_late_between = slot_reached(last_slot[LEAD], job_go_live);
  assign job_late = seq_ws_job_valid && !build_valid
      && (boundary[LEAD] ? job_late_at_boundary : job_late_between);

  // SUPERSEDE
  // A late set that is live nowhere gives way to a job waiting for a bank. A set live in one
  // direction is never abandoned, so the directions never hold different sets for long.
  assign supersede = seq_ws_bank_wait && pend_valid && pend_late && pend_live == '0 && go_live == '0
      && !set_flush;

  // A set that keeps every subband switches nothing, so it never waits. Its jobs did not wait for a
  // bank either, so it may complete while an older set is still pending.
  logic [SUBBAND_MAX-1:0] set_switch;

  assign set_switch = seq_ws_set_mask & ~seq_ws_set_keep;

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_pointer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active[dir]       <= '0;
        switch_valid[dir] <= 1'b0;
        switch_slot[dir]  <= '0;
        switch_mask[dir]  <= '0;
        released[dir]     <= 1'b1;
      end else if (go_live[dir]) begin
        active[dir]       <= active[dir] ^ pend_mask;
        switch_valid[dir] <= 1'b1;
        switch_slot[dir]  <= boundary_slot[dir];
        switch_mask[dir]  <= pend_mask;
        released[dir]     <= 1'b0;
      end else if (catch_up[dir]) begin
        active[dir]       <= active[dir] ^ pend_mask;
        switch_valid[dir] <= 1'b0;
        released[dir]     <= 1'b1;
      end else if (boundary[dir]) begin
        switch_valid[dir] <= 1'b0;
        released[dir]     <= 1'b1;
      end else if (set_flush || read_new[dir] || idle[dir]) begin
        released[dir] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid   <= 1'b0;
      build_go_live <= '0;
      build_alarmed <= 1'b0;
    end else if (set_flush || seq_ws_set_valid) begin
      build_valid   <= 1'b0;
      build_alarmed <= 1'b0;
    end else if (seq_ws_job_valid && !build_valid) begin
      build_valid   <= 1'b1;
      build_go_live <= job_go_live;
      build_alarmed <= job_late;
    end else if (boundary_late) begin
      build_alarmed <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_live  <= '0;
    end else if (set_flush || live_everywhere || supersede) begin
      pend_valid <= 1'b0;
      pend_live  <= '0;
    end else if (seq_ws_set_valid && set_switch != '0) begin
      pend_valid <= 1'b1;
      pend_live  <= '0;
    end else if (go_live != '0) begin
      pend_live <= pend_live | go_live;
    end
  end

  // A complete set only arrives while none is pending, so its slot and mask load without waiting for
  // the go-live decision of the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_go_live <= '0;
      pend_mask    <= '0;
      pend_late    <= 1'b0;
    end else if (seq_ws_set_valid && set_switch != '0 && !set_flush) begin
      pend_go_live <= seq_ws_set_abs_slot + ABS_SLOT_W'(seq_ws_set_d_delay);
      pend_mask    <= set_switch;
      pend_late    <= build_alarmed || boundary_late;
    end
  end

  // BANK OWNERSHIP
  for (genvar subband = 0; subband < SUBBAND_MAX; subband++) begin : g_owner
    logic [N_DIR-1:0] old_open;
    logic [N_DIR-1:0] pointer;

    for (genvar dir = 0; dir < N_DIR; dir++) begin : g_dir
      assign old_open[dir] = switch_mask[dir][subband] && switch_valid[dir] && !released[dir];
      assign pointer[dir]  = active[dir][subband];
    end

    assign ws_seq_bank_free[subband] = !pend_valid && old_open == '0
        && (pointer == '0 || pointer == '1);
    assign ws_seq_bank[subband] = !active[0][subband];
  end

  // READ, FIRST STAGE
  // The request cycle registers the pointer, the go-live decision and both slot comparisons, so that
  // no slot comparison lies in series with the bank select. A read in the cycle of a boundary pulse
  // already sees that boundary's switch.
  logic [ ABS_SLOT_W-1:0] live_distance;
  logic [ ABS_SLOT_W-1:0] record_distance;
  logic                   read_boundary;
  logic [ ABS_SLOT_W-1:0] read_boundary_slot;
  logic                   read_go_live;
  logic [SUBBAND_MAX-1:0] read_active;
  logic                   read_switch_valid;
  logic [ ABS_SLOT_W-1:0] read_switch_slot;
  logic [SUBBAND_MAX-1:0] read_switch_mask;

  // Select the read direction only in TRX. The UL builds have one direction, and a one-bit index
  // would reach past it.
  if (TRX_EN) begin : g_read_dir
    assign read_boundary      = boundary[read_dir];
    assign read_boundary_slot = boundary_slot[read_dir];
    assign read_go_live       = go_live[read_dir];
    assign read_active        = active[read_dir];
    assign read_switch_valid  = switch_valid[read_dir];
    assign read_switch_slot   = switch_slot[read_dir];
    assign read_switch_mask   = switch_mask[read_dir];
  end else begin : g_read_ul
    assign read_boundary      = boundary[0];
    assign read_boundary_slot = boundary_slot[0];
    assign read_go_live       = go_live[0];
    assign read_active        = active[0];
    assign read_switch_valid  = switch_valid[0];
    assign read_switch_slot   = switch_slot[0];
    assign read_switch_mask   = switch_mask[0];
  end

  assign live_distance   = mac_ws_rd_abs_slot - read_boundary_slot;
  assign record_distance = mac_ws_rd_abs_slot - read_switch_slot;

  logic                 read_valid_s1;
  logic [SUBBAND_W-1:0] read_subband_s1;
  logic                 read_half_s1;
  logic [          1:0] read_loaded_s1;
  logic                 read_active_s1;
  logic                 read_live_s1;  // the pending set goes live in this cycle
  logic                 read_old_if_live_s1;  // a switch now leaves this read on the old set
  logic                 read_old_if_record_s1;  // the last switch leaves this read on the old set

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= mac_ws_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_ws_rd_valid) begin
      read_subband_s1 <= mac_ws_rd_subband;
      read_half_s1 <= mac_ws_rd_half;
      read_loaded_s1 <= loaded[mac_ws_rd_subband];
      read_active_s1 <= read_active[mac_ws_rd_subband];
      read_live_s1 <= read_go_live && pend_mask[mac_ws_rd_subband];
      read_old_if_live_s1 <= live_distance[ABS_SLOT_W-1];
      read_old_if_record_s1 <= read_switch_valid && !read_boundary
          && read_switch_mask[mac_ws_rd_subband] && record_distance[ABS_SLOT_W-1];
    end
  end

  // READ, SECOND STAGE
  logic read_bank_s1;

  assign read_bank_s1 = read_live_s1 ? !read_active_s1 ^ read_old_if_live_s1
      : read_active_s1 ^ read_old_if_record_s1;

  for (genvar beam = 0; beam < N_BEAM; beam++) begin : g_read
    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        ws_mac_weight[beam] <= read_loaded_s1[read_bank_s1]
            ? bank_q[read_subband_s1][read_bank_s1][beam][read_half_s1] : '0;
      end
    end
  end

  // CALIBRATION TABLES
  // The shadow table takes the register writes. Next and current move with the configuration epochs,
  // so a vector always finds the whole table of its own epoch.
  if (TRX_EN) begin : g_cal
    logic [SUBBAND_MAX-1:0][N_ANT-1:0][CPX_W-1:0] cal_shadow;
    logic [SUBBAND_MAX-1:0][N_ANT-1:0][CPX_W-1:0] cal_next;
    logic [SUBBAND_MAX-1:0][N_ANT-1:0][CPX_W-1:0] cal_cur;
    logic                                         read_epoch_next;
    logic                                         read_epoch_next_s1;
    logic [      N_ANT-1:0][CPX_W-1:0]            read_table;

    for (genvar subband = 0; subband < SUBBAND_MAX; subband++) begin : g_cal_subband
      for (genvar antenna = 0; antenna < N_ANT; antenna++) begin : g_cal_antenna
        logic entry_write;

        assign entry_write = ctl_ws_cal_wr_valid && ctl_ws_cal_subband == SUBBAND_W'(subband)
            && ctl_ws_cal_antenna == 6'(antenna);

        // One enable per byte lane
        for (genvar lane = 0; lane < CPX_W / 8; lane++) begin : g_cal_lane
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cal_shadow[subband][antenna][8*lane+:8] <= CAL_ONE[8*lane+:8];
            end else if (entry_write && ctl_ws_cal_strobe[lane]) begin
              cal_shadow[subband][antenna][8*lane+:8] <= ctl_ws_cal_data[8*lane+:8];
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cal_next <= {(SUBBAND_MAX * N_ANT) {CAL_ONE}};
      end else if (!ctl_all_enable || tim_ws_epoch_commit) begin
        cal_next <= cal_shadow;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cal_cur <= {(SUBBAND_MAX * N_ANT) {CAL_ONE}};
      end else if (!ctl_all_enable) begin
        cal_cur <= cal_shadow;
      end else if (tim_ws_epoch_commit || tim_ws_epoch_retire) begin
        cal_cur <= cal_next;
      end
    end

    // The epoch pulses are high in the first cycle that shows the new epoch, so the tables show it one
    // cycle later. The epoch of a read is therefore chosen in the request cycle and its table row is
    // read in the next, which always finds the table of that epoch.
    logic unused_epoch_cfg;

    assign unused_epoch_cfg = ^tim_all_ul_epoch_next.cfg;
    assign read_epoch_next  = slot_reached(mac_ws_rd_abs_slot, tim_all_ul_epoch_next.first_slot);

    always_ff @(posedge clk) begin
      if (mac_ws_rd_valid) begin
        read_epoch_next_s1 <= read_epoch_next;
      end
    end

    assign read_table = read_epoch_next_s1 ? cal_next[read_subband_s1] : cal_cur[read_subband_s1];

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        ws_mac_cal <= read_half_s1 ? read_table[N_ANT-1:N_COL] : read_table[N_COL-1:0];
      end
    end
  end else begin : g_no_cal
    logic unused_dl;

    assign ws_mac_cal = {N_COL{CAL_ONE}};
    assign unused_dl = ^{
        ctl_all_enable,
        ctl_ws_cal_wr_valid,
        ctl_ws_cal_antenna,
        ctl_ws_cal_subband,
        ctl_ws_cal_data,
        ctl_ws_cal_strobe,
        mac_ws_rd_dir,
        mac_ws_dl_idle,
        tim_ws_dl_slot_start,
        tim_ws_dl_abs_slot,
        tim_ws_epoch_commit,
        tim_ws_epoch_retire,
        tim_all_ul_epoch_next
    };
  end

  // ALARMS AND QUIET
  logic deadline_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_pulse    <= 1'b0;
      ws_ctl_superseded <= 1'b0;
      ws_ctl_quiet      <= 1'b0;
    end else begin
      deadline_pulse    <= !set_flush && (boundary_late || job_late || supersede);
      ws_ctl_superseded <= supersede;
      ws_ctl_quiet      <= ctl_all_soft_reset;
    end
  end

  always_comb begin
    ws_ctl_alarm          = '0;
    ws_ctl_alarm.deadline = deadline_pulse;
  end

endmodule
