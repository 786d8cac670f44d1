// Double-buffered weight banks with in-band activation at UL slot boundaries.
module cm_weight_store
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned N_BEAM = 16,
    localparam int unsigned N_COL = N_ANT / 2,
    localparam int unsigned BEAM_W = 4,
    localparam int unsigned BEAM_INDEX_W = $clog2(N_BEAM)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              ctl_all_soft_reset,
    // SELECTOR WRITES
    input  logic                                              sel_ws_wr_valid,
    input  logic      [  SUBBAND_W-1:0]                       sel_ws_wr_subband,
    input  logic                                              sel_ws_wr_bank,
    input  logic      [     BEAM_W-1:0]                       sel_ws_wr_beam,
    input  logic      [      N_ANT-1:0][CPX_W-1:0]            sel_ws_wr_weights,
    // MAC READS
    input  logic                                              mac_ws_rd_valid,
    input  logic      [  SUBBAND_W-1:0]                       mac_ws_rd_subband,
    input  logic      [ ABS_SLOT_W-1:0]                       mac_ws_rd_abs_slot,
    input  logic                                              mac_ws_rd_half,
    output logic      [     N_BEAM-1:0][N_COL-1:0][CPX_W-1:0] ws_mac_weight,
    input  logic                                              mac_ws_ul_idle,
    // SLOT BOUNDARIES
    input  logic                                              tim_ws_ul_slot_valid,
    input  logic      [ ABS_SLOT_W-1:0]                       tim_ws_ul_abs_slot,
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
    // CONTROL
    output cm_alarm_t                                         ws_ctl_alarm,
    output logic                                              ws_ctl_quiet
);

  // Non-negative 16-bit modular distance, so slot comparisons survive the wrap.
  function automatic logic slot_reached(logic [ABS_SLOT_W-1:0] slot, logic [ABS_SLOT_W-1:0] target);
    logic [ABS_SLOT_W-1:0] distance;
    distance = slot - target;
    return !distance[ABS_SLOT_W-1];
  endfunction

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
    end else if (sel_ws_wr_valid) begin
      loaded[sel_ws_wr_subband][sel_ws_wr_bank] <= 1'b1;
    end
  end

  // POINTERS AND SWITCH RECORD
  logic [SUBBAND_MAX-1:0] active;
  logic                   switch_valid;
  logic [ ABS_SLOT_W-1:0] switch_slot;
  logic [SUBBAND_MAX-1:0] switch_mask;
  logic                   released;

  // SET STATE
  logic                   build_valid;
  logic [ ABS_SLOT_W-1:0] build_go_live;
  logic                   build_alarmed;
  logic                   pend_valid;
  logic [ ABS_SLOT_W-1:0] pend_go_live;
  logic [SUBBAND_MAX-1:0] pend_mask;
  logic [ ABS_SLOT_W-1:0] ul_slot;

  logic                   go_live;
  logic                   boundary_late;
  logic [ ABS_SLOT_W-1:0] slot_now;
  logic [ ABS_SLOT_W-1:0] job_go_live;
  logic                   job_late;
  logic                   read_new;

  assign go_live = tim_ws_ul_slot_valid && pend_valid && !ctl_all_soft_reset && slot_reached(
      tim_ws_ul_abs_slot, pend_go_live
  );
  assign boundary_late = tim_ws_ul_slot_valid && build_valid && !build_alarmed && slot_reached(
      tim_ws_ul_abs_slot, build_go_live
  );
  assign slot_now = tim_ws_ul_slot_valid ? tim_ws_ul_abs_slot : ul_slot;
  assign job_go_live = seq_ws_job_abs_slot + ABS_SLOT_W'(seq_ws_job_d_delay);
  assign job_late = seq_ws_job_valid && !build_valid && slot_reached(slot_now, job_go_live);
  assign read_new = mac_ws_rd_valid && slot_reached(mac_ws_rd_abs_slot, switch_slot);

  // A set that keeps every subband switches nothing, so it never waits. Its jobs did not wait for a
  // bank either, so it may complete while an older set is still pending.
  logic [SUBBAND_MAX-1:0] set_switch;

  assign set_switch = seq_ws_set_mask & ~seq_ws_set_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_slot <= '0;
    end else if (tim_ws_ul_slot_valid) begin
      ul_slot <= tim_ws_ul_abs_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= '0;
      switch_valid <= 1'b0;
      switch_slot  <= '0;
      switch_mask  <= '0;
      released     <= 1'b1;
    end else if (go_live) begin
      active       <= active ^ pend_mask;
      switch_valid <= 1'b1;
      switch_slot  <= tim_ws_ul_abs_slot;
      switch_mask  <= pend_mask;
      released     <= 1'b0;
    end else if (tim_ws_ul_slot_valid) begin
      switch_valid <= 1'b0;
      released     <= 1'b1;
    end else if (ctl_all_soft_reset || read_new || mac_ws_ul_idle) begin
      released <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid   <= 1'b0;
      build_go_live <= '0;
      build_alarmed <= 1'b0;
    end else if (ctl_all_soft_reset || seq_ws_set_valid) begin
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
      pend_valid   <= 1'b0;
      pend_go_live <= '0;
      pend_mask    <= '0;
    end else if (ctl_all_soft_reset || go_live) begin
      pend_valid <= 1'b0;
    end else if (seq_ws_set_valid && set_switch != '0) begin
      pend_valid   <= 1'b1;
      pend_go_live <= seq_ws_set_abs_slot + ABS_SLOT_W'(seq_ws_set_d_delay);
      pend_mask    <= set_switch;
    end
  end

  // BANK OWNERSHIP
  for (genvar subband = 0; subband < SUBBAND_MAX; subband++) begin : g_owner
    assign ws_seq_bank_free[subband] = !pend_valid && !(switch_mask[subband] && switch_valid && !released);
    assign ws_seq_bank[subband] = !active[subband];
  end

  // READ
  // A read in the cycle of a boundary pulse already sees that boundary's switch.
  logic [SUBBAND_MAX-1:0] read_active;
  logic                   read_switched;
  logic [ ABS_SLOT_W-1:0] read_switch_slot;
  logic [SUBBAND_MAX-1:0] read_switch_mask;
  logic [ ABS_SLOT_W-1:0] read_distance;
  logic                   read_old;
  logic                   read_bank;
  logic                   read_loaded;

  assign read_active = go_live ? active ^ pend_mask : active;
  assign read_switched = go_live || (switch_valid && !tim_ws_ul_slot_valid);
  assign read_switch_slot = go_live ? tim_ws_ul_abs_slot : switch_slot;
  assign read_switch_mask = go_live ? pend_mask : switch_mask;
  assign read_distance = mac_ws_rd_abs_slot - read_switch_slot;
  assign read_old         = read_switched && read_switch_mask[mac_ws_rd_subband] && read_distance[ABS_SLOT_W-1];
  assign read_bank = read_active[mac_ws_rd_subband] ^ read_old;
  assign read_loaded = loaded[mac_ws_rd_subband][read_bank];

  for (genvar beam = 0; beam < N_BEAM; beam++) begin : g_read
    always_ff @(posedge clk) begin
      if (mac_ws_rd_valid) begin
        ws_mac_weight[beam] <= read_loaded
            ? bank_q[mac_ws_rd_subband][read_bank][beam][mac_ws_rd_half] : '0;
      end
    end
  end

  // ALARMS AND QUIET
  logic deadline_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_pulse <= 1'b0;
      ws_ctl_quiet   <= 1'b0;
    end else begin
      deadline_pulse <= !ctl_all_soft_reset && (boundary_late || job_late);
      ws_ctl_quiet   <= ctl_all_soft_reset;
    end
  end

  always_comb begin
    ws_ctl_alarm          = '0;
    ws_ctl_alarm.deadline = deadline_pulse;
  end

endmodule
