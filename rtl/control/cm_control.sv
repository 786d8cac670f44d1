// APB4 register file, sticky alarms, interrupt and soft-reset sequencing.
module cm_control
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT       = 64,
    parameter int unsigned N_BEAM      = 16,
    parameter bit          TRX_EN      = 1'b0,
    parameter int unsigned N_ALARM_SRC = 8,
    parameter int unsigned N_QUIET     = 8
) (
    input logic clk,
    input logic rst_n,
    // APB4 subordinate
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [31:0] apb_prdata,
    output logic apb_pslverr,
    // to every unit
    output logic ctl_all_enable,
    output logic ctl_all_soft_reset,
    output logic ctl_ing_soft_request,
    output cm_static_cfg_t ctl_all_static,
    output logic ctl_all_ant_change,
    input logic [N_QUIET-1:0] all_ctl_quiet,
    input cm_alarm_t [N_ALARM_SRC-1:0] all_ctl_alarm,
    output logic irq,
    // timing
    output logic [11:0] ctl_tim_pulse_window,
    output cm_epoch_cfg_t ctl_tim_epoch_cfg,
    output logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table,
    output logic ctl_tim_commit_req,
    input logic tim_ctl_commit_done,
    input logic tim_ctl_ul_valid,
    input logic [SLOT_W-1:0] tim_ctl_ul_slot,
    input logic [SYMBOL_W-1:0] tim_ctl_ul_symbol,
    input logic [9:0] tim_ctl_ul_frame,
    input logic [ABS_SLOT_W-1:0] tim_ctl_ul_abs_slot,
    input logic [ABS_SLOT_W-1:0] tim_ctl_dl_abs_slot,
    // calibration writes to the weight store
    output logic ctl_ws_cal_wr_valid,
    output logic [5:0] ctl_ws_cal_antenna,
    output logic [SUBBAND_W-1:0] ctl_ws_cal_subband,
    output logic [31:0] ctl_ws_cal_data,
    output logic [3:0] ctl_ws_cal_strobe,
    // report ring
    output logic [31:0] ctl_rpt_ring_base,
    output logic [15:0] ctl_rpt_ring_size,
    output logic [15:0] ctl_rpt_rd_ptr,
    output logic ctl_rpt_ring_clear,
    input logic [15:0] rpt_ctl_wr_ptr,
    input logic rpt_ctl_busy,

    input logic ws_ctl_superseded
);

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [9:0] ADDR_ID = 10'h000;
  localparam logic [9:0] ADDR_BUILD = 10'h001;
  localparam logic [9:0] ADDR_CTRL = 10'h002;
  localparam logic [9:0] ADDR_STATIC0 = 10'h003;
  localparam logic [9:0] ADDR_STATIC1 = 10'h004;
  localparam logic [9:0] ADDR_SHADOW0 = 10'h005;
  localparam logic [9:0] ADDR_SHADOW1 = 10'h006;
  localparam logic [9:0] ADDR_COMMIT = 10'h007;
  localparam logic [9:0] ADDR_STATUS = 10'h008;
  localparam logic [9:0] ADDR_IRQ_ENABLE = 10'h009;
  localparam logic [9:0] ADDR_IRQ_STATUS = 10'h00A;
  localparam logic [9:0] ADDR_SHADOW2 = 10'h00B;
  localparam logic [9:0] ADDR_POSITION = 10'h00C;
  localparam logic [9:0] ADDR_ABS_SLOT = 10'h00D;
  localparam logic [9:0] ADDR_COUNT_BASE = 10'h010;
  localparam logic [9:0] ADDR_CAL_INDEX = 10'h020;
  localparam logic [9:0] ADDR_CAL_DATA = 10'h021;
  localparam logic [9:0] ADDR_RING_BASE = 10'h024;
  localparam logic [9:0] ADDR_RING_SIZE = 10'h025;
  localparam logic [9:0] ADDR_RING_WR_PTR = 10'h026;
  localparam logic [9:0] ADDR_RING_RD_PTR = 10'h027;
  localparam logic [9:0] ADDR_COUNT_HIGH = 10'h028;  // counters of alarms 16 and up
  localparam logic [9:0] ADDR_SUPERSEDED = 10'h029;
  localparam logic [9:0] ADDR_SYMTAB_BASE = 10'h040;

  localparam logic [31:0] ID_VALUE = 32'h434D_0102;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned COUNT_LOW_N = 16;
  localparam int unsigned REFRESH_MAX = 256;
  localparam int unsigned SYMTAB_W = 2 * SYMBOLS_PER_SLOT;
  localparam int unsigned SOFT_HOLD_W = 2;

  // ---------------------------------------------------------------------------
  // APB DECODE
  // ---------------------------------------------------------------------------
  logic               ready_q;
  logic               access;
  logic               write;
  logic [        9:0] word;
  logic               aligned;
  logic [       31:0] byte_mask;
  logic               is_count;
  logic               is_symtab;
  logic [ALARM_N-1:0] count_select;
  logic [        4:0] symtab_index;
  logic               unused_apb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_pready = ready_q;
  assign access = apb_psel && apb_penable && ready_q;
  assign write = access && apb_pwrite;
  assign word = apb_paddr[11:2];
  assign aligned = (apb_paddr[1:0] == 2'b00);
  assign byte_mask = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};

  // The counters of alarms 0 to 15 fill the words up to CAL_INDEX, so the later ones start at 0x0A0
  for (genvar alarm = 0; alarm < ALARM_N; alarm++) begin : g_count_select
    if (alarm < COUNT_LOW_N) begin : g_low
      assign count_select[alarm] = (word == ADDR_COUNT_BASE + 10'(alarm));
    end else begin : g_high
      assign count_select[alarm] = (word == ADDR_COUNT_HIGH + 10'(alarm - COUNT_LOW_N));
    end
  end

  assign is_count = |count_select;
  assign is_symtab = (word >= ADDR_SYMTAB_BASE) &&
      (word < ADDR_SYMTAB_BASE + 10'(SLOTS_PER_FRAME_MAX));
  assign symtab_index = 5'(word - ADDR_SYMTAB_BASE);
  assign unused_apb = ^apb_pprot;

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER STATE
  // ---------------------------------------------------------------------------
  logic                                                  enable_q;
  logic                                                  soft_reset_q;
  logic          [        SOFT_HOLD_W-1:0]               soft_hold;
  logic                                                  quiet_all_s1;
  logic          [                    8:0]               n_prb_q;
  logic                                                  ant64_q;
  logic                                                  scs30_q;
  logic          [                    3:0]               dl_advance_q;
  logic          [                   15:0]               pulse_offset_q;
  logic          [                   11:0]               pulse_window_q;
  cm_epoch_cfg_t                                         shadow_q;
  logic                                                  commit_req_q;
  logic                                                  restart_set_s1;
  logic          [            ALARM_N-1:0]               status_q;
  logic          [            ALARM_N-1:0]               irq_enable_q;
  logic                                                  irq_q;
  logic          [            ALARM_N-1:0][ COUNT_W-1:0] count_q;
  logic          [            COUNT_W-1:0]               superseded_q;
  logic          [                    5:0]               cal_antenna_q;
  logic          [          SUBBAND_W-1:0]               cal_subband_q;
  logic          [                   31:9]               ring_base_q;
  logic          [                   15:0]               ring_size_q;
  logic          [                   15:0]               ring_rd_ptr_q;
  logic          [SLOTS_PER_FRAME_MAX-1:0][SYMTAB_W-1:0] symtab_q;

  // ---------------------------------------------------------------------------
  // REGISTER IMAGES
  // ---------------------------------------------------------------------------
  logic          [                   31:0]               build_value;
  logic          [                   31:0]               ctrl_value;
  logic          [                   31:0]               static0_value;
  logic          [                   31:0]               static1_value;
  logic          [                   31:0]               shadow0_value;
  logic          [                   31:0]               shadow1_value;
  logic          [                   31:0]               shadow2_value;
  logic          [                   31:0]               position_value;
  logic          [                   31:0]               cal_index_value;

  assign build_value = {15'd0, TRX_EN, 3'd0, 5'(N_BEAM), 8'(N_ANT)};
  assign ctrl_value = {30'd0, soft_reset_q, enable_q};
  assign static0_value = {4'd0, dl_advance_q, 7'd0, scs30_q, 3'd0, ant64_q, 3'd0, n_prb_q};
  assign static1_value = {4'd0, pulse_window_q, pulse_offset_q};
  assign shadow0_value = {
    4'd0, shadow_q.k_forget, 4'd0, shadow_q.sweeps, 5'd0, shadow_q.n_subband, 3'd0, shadow_q.n_beam
  };
  assign shadow1_value = {13'd0, shadow_q.dl_shift, 5'd0, shadow_q.out_shift, 5'd0, shadow_q.d_delay};
  assign shadow2_value = {
    shadow_q.capture_thr,
    7'd0,
    shadow_q.refresh,
    2'd0,
    shadow_q.warm_sweeps,
    2'd0,
    shadow_q.restart,
    shadow_q.track_en
  };
  assign position_value = {
    tim_ctl_ul_valid, 5'd0, tim_ctl_ul_frame, 4'd0, tim_ctl_ul_symbol, 3'd0, tim_ctl_ul_slot
  };
  assign cal_index_value = {22'd0, cal_subband_q, 2'd0, cal_antenna_q};

  // ---------------------------------------------------------------------------
  // ADDRESSED REGISTER
  // ---------------------------------------------------------------------------
  logic [31:0] register_image;

  always_comb begin
    register_image = '0;
    unique case (word)
      ADDR_ID: register_image = ID_VALUE;
      ADDR_BUILD: register_image = build_value;
      ADDR_CTRL: register_image = ctrl_value;
      ADDR_STATIC0: register_image = static0_value;
      ADDR_STATIC1: register_image = static1_value;
      ADDR_SHADOW0: register_image = shadow0_value;
      ADDR_SHADOW1: register_image = shadow1_value;
      ADDR_SHADOW2: register_image = shadow2_value;
      ADDR_COMMIT: register_image = 32'(commit_req_q);
      ADDR_STATUS: register_image = 32'(status_q);
      ADDR_IRQ_ENABLE: register_image = 32'(irq_enable_q);
      ADDR_IRQ_STATUS: register_image = 32'(status_q & irq_enable_q);
      ADDR_POSITION: register_image = position_value;
      ADDR_ABS_SLOT: register_image = {TRX_EN ? tim_ctl_dl_abs_slot : 16'd0, tim_ctl_ul_abs_slot};
      ADDR_CAL_INDEX: register_image = cal_index_value;
      ADDR_RING_BASE: register_image = {ring_base_q, 9'd0};
      ADDR_RING_SIZE: register_image = 32'(ring_size_q);
      ADDR_RING_WR_PTR: register_image = 32'(rpt_ctl_wr_ptr);
      ADDR_RING_RD_PTR: register_image = 32'(ring_rd_ptr_q);
      ADDR_SUPERSEDED: register_image = 32'(superseded_q);
      default: begin
        for (int alarm = 0; alarm < ALARM_N; alarm++) begin
          if (count_select[alarm]) begin
            register_image = 32'(count_q[alarm]);
          end
        end
        for (int slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) begin
          if (is_symtab && (symtab_index == 5'(slot))) begin
            register_image = 32'(symtab_q[slot]);
          end
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // WRITE DATA AND RANGE CHECKS
  // ---------------------------------------------------------------------------
  logic [       31:0] merged;
  logic [ALARM_N-1:0] clear_bits;
  logic               static0_bad;
  logic               shadow0_bad;
  logic               shadow1_bad;
  logic               shadow2_bad;
  logic               rd_ptr_bad;

  assign merged = merge(register_image, apb_pwdata, byte_mask);
  assign clear_bits = apb_pwdata[ALARM_N-1:0] & byte_mask[ALARM_N-1:0];

  // Range checks on each field's own merged value, to keep the read mux out of the write enables
  logic [              8:0] n_prb_new;
  logic                     scs30_new;
  logic [              3:0] dl_advance_new;
  logic [              4:0] n_beam_new;
  logic [              2:0] n_subband_new;
  logic [              3:0] sweeps_new;
  logic [              2:0] d_delay_new;
  logic [              1:0] warm_sweeps_new;
  logic [TRK_REFRESH_W-1:0] refresh_new;
  logic [             15:0] rd_ptr_new;

  assign n_prb_new = (n_prb_q & ~byte_mask[8:0]) | (apb_pwdata[8:0] & byte_mask[8:0]);
  assign scs30_new = byte_mask[16] ? apb_pwdata[16] : scs30_q;
  assign dl_advance_new = byte_mask[24] ? apb_pwdata[27:24] : dl_advance_q;
  assign n_beam_new = byte_mask[0] ? apb_pwdata[4:0] : shadow_q.n_beam;
  assign n_subband_new = byte_mask[8] ? apb_pwdata[10:8] : shadow_q.n_subband;
  assign sweeps_new = byte_mask[16] ? apb_pwdata[19:16] : shadow_q.sweeps;
  assign d_delay_new = byte_mask[0] ? apb_pwdata[2:0] : shadow_q.d_delay;
  assign warm_sweeps_new = byte_mask[0] ? apb_pwdata[5:4] : shadow_q.warm_sweeps;
  assign refresh_new = (shadow_q.refresh & ~byte_mask[16:8]) | (apb_pwdata[16:8] & byte_mask[16:8]);
  assign rd_ptr_new = (ring_rd_ptr_q & ~byte_mask[15:0]) | (apb_pwdata[15:0] & byte_mask[15:0]);

  assign static0_bad = (n_prb_new < 9'(PRB_MIN)) || (n_prb_new > 9'(PRB_MAX)) ||
      (dl_advance_new > (scs30_new ? 4'd13 : 4'd6));
  assign shadow0_bad = (n_beam_new == 5'd0) || (n_beam_new > 5'(N_BEAM)) || (n_subband_new == 3'd0) ||
      (n_subband_new > 3'(SUBBAND_MAX)) || (sweeps_new < 4'd4) || (sweeps_new > 4'd10);
  assign shadow1_bad = (d_delay_new < 3'd2) || (d_delay_new > 3'd4);
  assign shadow2_bad = (warm_sweeps_new == 2'd0) || (refresh_new == '0) ||
      (refresh_new > TRK_REFRESH_W'(REFRESH_MAX));
  assign rd_ptr_bad = (rd_ptr_new >= ring_size_q);

  // ---------------------------------------------------------------------------
  // ERROR AND WRITE STROBES
  // ---------------------------------------------------------------------------
  logic mapped;
  logic is_static;
  logic is_ring;
  logic range_bad;
  logic write_aligned;

  always_comb begin
    mapped = 1'b1;
    unique case (word)
      ADDR_ID, ADDR_BUILD, ADDR_CTRL, ADDR_STATIC0, ADDR_STATIC1, ADDR_SHADOW0, ADDR_SHADOW1,
      ADDR_SHADOW2, ADDR_COMMIT, ADDR_STATUS, ADDR_IRQ_ENABLE, ADDR_IRQ_STATUS, ADDR_POSITION,
      ADDR_ABS_SLOT, ADDR_CAL_INDEX, ADDR_CAL_DATA, ADDR_RING_BASE, ADDR_RING_SIZE, ADDR_RING_WR_PTR,
      ADDR_RING_RD_PTR, ADDR_SUPERSEDED:
      mapped = 1'b1;
      default: mapped = is_count || is_symtab;
    endcase
    mapped = mapped && aligned;
  end

  assign is_ring   = (word == ADDR_RING_BASE) || (word == ADDR_RING_SIZE);
  assign is_static = (word == ADDR_STATIC0) || (word == ADDR_STATIC1) || is_ring;

  always_comb begin
    unique case (word)
      ADDR_STATIC0:     range_bad = static0_bad;
      ADDR_SHADOW0:     range_bad = shadow0_bad;
      ADDR_SHADOW1:     range_bad = shadow1_bad;
      ADDR_SHADOW2:     range_bad = shadow2_bad;
      ADDR_RING_RD_PTR: range_bad = rd_ptr_bad;
      default:          range_bad = 1'b0;
    endcase
  end

  // The ring is moved only while the report writer holds no record and has no burst in flight
  assign apb_pslverr = access && (!mapped || (apb_pwrite && ((is_static && enable_q) ||
      (is_ring && rpt_ctl_busy) || range_bad)));
  assign write_aligned = write && aligned;

  logic wr_ctrl;
  logic wr_static0;
  logic wr_static1;
  logic wr_shadow0;
  logic wr_shadow1;
  logic wr_shadow2;
  logic wr_commit;
  logic wr_status;
  logic wr_irq_enable;
  logic wr_count;
  logic wr_superseded;
  logic wr_cal_index;
  logic wr_cal_data;
  logic wr_ring_base;
  logic wr_ring_size;
  logic wr_ring_rd_ptr;
  logic wr_symtab;

  assign wr_ctrl        = write_aligned && (word == ADDR_CTRL);
  assign wr_static0     = write_aligned && (word == ADDR_STATIC0) && !enable_q && !static0_bad;
  assign wr_static1     = write_aligned && (word == ADDR_STATIC1) && !enable_q;
  assign wr_shadow0     = write_aligned && (word == ADDR_SHADOW0) && !shadow0_bad;
  assign wr_shadow1     = write_aligned && (word == ADDR_SHADOW1) && !shadow1_bad;
  assign wr_shadow2     = write_aligned && (word == ADDR_SHADOW2) && !shadow2_bad;
  assign wr_commit      = write_aligned && (word == ADDR_COMMIT) && clear_bits[0];
  assign wr_status      = write_aligned && (word == ADDR_STATUS);
  assign wr_irq_enable  = write_aligned && (word == ADDR_IRQ_ENABLE);
  assign wr_count       = write_aligned && is_count;
  assign wr_superseded  = write_aligned && (word == ADDR_SUPERSEDED);
  assign wr_cal_index   = write_aligned && (word == ADDR_CAL_INDEX);
  assign wr_cal_data    = write_aligned && (word == ADDR_CAL_DATA);
  assign wr_ring_base   = write_aligned && (word == ADDR_RING_BASE) && !enable_q && !rpt_ctl_busy;
  assign wr_ring_size   = write_aligned && (word == ADDR_RING_SIZE) && !enable_q && !rpt_ctl_busy;
  assign wr_ring_rd_ptr = write_aligned && (word == ADDR_RING_RD_PTR) && !rd_ptr_bad;
  assign wr_symtab      = write_aligned && is_symtab;

  // ---------------------------------------------------------------------------
  // CONTROL AND SOFT RESET
  // ---------------------------------------------------------------------------
  logic disable_write;
  logic soft_reset_start;
  logic soft_reset_end;

  // Clearing ENABLE flushes the datapath like a soft reset, so no work of the old settings outlives the disable
  assign disable_write = wr_ctrl && enable_q && !merged[0];
  assign soft_reset_start = wr_ctrl && (clear_bits[1] || disable_write) && !soft_reset_q;
  assign soft_reset_end   = soft_reset_q && (soft_hold == '1) && quiet_all_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (wr_ctrl) begin
      enable_q <= merged[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_all_s1 <= 1'b0;
    end else begin
      quiet_all_s1 <= &all_ctl_quiet;
    end
  end

  // At least four cycles of soft reset, so every unit has seen it before its quiet is trusted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_q <= 1'b0;
      soft_hold    <= '0;
    end else if (soft_reset_start) begin
      soft_reset_q <= 1'b1;
      soft_hold    <= '0;
    end else if (soft_reset_end) begin
      soft_reset_q <= 1'b0;
      soft_hold    <= '0;
    end else if (soft_reset_q && (soft_hold != '1)) begin
      soft_hold <= soft_hold + SOFT_HOLD_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // STATIC AND SHADOW CONFIGURATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_prb_q      <= 9'(PRB_MAX);
      ant64_q      <= 1'b1;
      scs30_q      <= 1'b1;
      dl_advance_q <= '0;
    end else if (wr_static0) begin
      n_prb_q      <= merged[8:0];
      ant64_q      <= merged[12];
      scs30_q      <= merged[16];
      dl_advance_q <= merged[27:24];
    end
  end

  // Antenna count change for the weight store, in the first cycle that shows the new value
  logic ant_change_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_change_s1 <= 1'b0;
    end else begin
      ant_change_s1 <= (N_ANT == 64) && wr_static0 && (merged[12] != ant64_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_offset_q <= '0;
      pulse_window_q <= 12'd64;
    end else if (wr_static1) begin
      pulse_offset_q <= merged[15:0];
      pulse_window_q <= merged[27:16];
    end
  end

  // RESTART is cleared by the commit that carries it, enabled or not, which the timing unit acknowledges one
  // cycle after it sampled the shadow. A 1 written in that cycle or the one before missed the commit, so it stays.
  logic restart_write;

  assign restart_write = wr_shadow2 && byte_mask[0];

  // Shadow record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.n_beam      <= 5'(N_BEAM);
      shadow_q.n_subband   <= 3'(SUBBAND_MAX);
      shadow_q.sweeps      <= 4'd8;
      shadow_q.k_forget    <= '0;
      shadow_q.d_delay     <= 3'd2;
      shadow_q.out_shift   <= '0;
      shadow_q.dl_shift    <= '0;
      shadow_q.track_en    <= 1'b0;
      shadow_q.warm_sweeps <= 2'd1;
      shadow_q.refresh     <= TRK_REFRESH_W'(REFRESH_MAX);
      shadow_q.capture_thr <= TRK_CAPTURE_RESET;
      shadow_q.restart     <= 1'b0;
    end else begin
      if (wr_shadow0) begin
        shadow_q.n_beam    <= merged[4:0];
        shadow_q.n_subband <= merged[10:8];
        shadow_q.sweeps    <= merged[19:16];
        shadow_q.k_forget  <= merged[27:24];
      end

      if (wr_shadow1) begin
        shadow_q.d_delay   <= merged[2:0];
        shadow_q.out_shift <= merged[10:8];
        shadow_q.dl_shift  <= merged[18:16];
      end

      if (wr_shadow2) begin
        shadow_q.track_en    <= merged[0];
        shadow_q.warm_sweeps <= merged[5:4];
        shadow_q.refresh     <= merged[16:8];
        shadow_q.capture_thr <= merged[31:24];
      end

      if (restart_write) begin
        shadow_q.restart <= apb_pwdata[1];
      end else if (tim_ctl_commit_done && !restart_set_s1) begin
        shadow_q.restart <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_set_s1 <= 1'b0;
    end else begin
      restart_set_s1 <= restart_write && apb_pwdata[1];
    end
  end

  for (genvar slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) begin : g_symtab
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        symtab_q[slot] <= '0;
      end else if (wr_symtab && (symtab_index == 5'(slot))) begin
        symtab_q[slot] <= merged[SYMTAB_W-1:0];
      end
    end
  end

  // A new request in the cycle of the done pulse is kept, so it is taken at a later boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req_q <= 1'b0;
    end else if (wr_commit) begin
      commit_req_q <= 1'b1;
    end else if (tim_ctl_commit_done) begin
      commit_req_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ALARMS, COUNTERS AND INTERRUPT
  // ---------------------------------------------------------------------------
  logic [ALARM_N-1:0] alarm_in;
  logic [ALARM_N-1:0] status_clear;

  always_comb begin
    alarm_in = '0;
    for (int source = 0; source < int'(N_ALARM_SRC); source++) begin
      alarm_in = alarm_in | all_ctl_alarm[source];
    end
  end

  assign status_clear = wr_status ? clear_bits : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (wr_status || (alarm_in != '0)) begin
      status_q <= (status_q & ~status_clear) | alarm_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_irq_enable) begin
      irq_enable_q <= merged[ALARM_N-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  for (genvar alarm = 0; alarm < ALARM_N; alarm++) begin : g_count
    logic count_clear;

    assign count_clear = wr_count && count_select[alarm];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[alarm] <= '0;
      end else if (alarm_in[alarm]) begin
        if (count_clear) begin
          count_q[alarm] <= COUNT_W'(1);
        end else if (count_q[alarm] != '1) begin
          count_q[alarm] <= count_q[alarm] + COUNT_W'(1);
        end
      end else if (count_clear) begin
        count_q[alarm] <= '0;
      end
    end
  end

  // SUPERSEDED SETS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      superseded_q <= '0;
    end else if (ws_ctl_superseded) begin
      if (wr_superseded) begin
        superseded_q <= COUNT_W'(1);
      end else if (superseded_q != '1) begin
        superseded_q <= superseded_q + COUNT_W'(1);
      end
    end else if (wr_superseded) begin
      superseded_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // CALIBRATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_antenna_q <= '0;
      cal_subband_q <= '0;
    end else if (wr_cal_index) begin
      cal_antenna_q <= merged[5:0];
      cal_subband_q <= merged[9:8];
    end else if (wr_cal_data) begin
      {cal_subband_q, cal_antenna_q} <= {cal_subband_q, cal_antenna_q} + 8'd1;
    end
  end

  // The strobes go with the data because the weight store holds the entry and merges its lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ws_cal_wr_valid <= 1'b0;
      ctl_ws_cal_antenna  <= '0;
      ctl_ws_cal_subband  <= '0;
      ctl_ws_cal_data     <= '0;
      ctl_ws_cal_strobe   <= '0;
    end else begin
      ctl_ws_cal_wr_valid <= wr_cal_data && TRX_EN;
      if (wr_cal_data) begin
        ctl_ws_cal_antenna <= cal_antenna_q;
        ctl_ws_cal_subband <= cal_subband_q;
        ctl_ws_cal_data    <= apb_pwdata;
        ctl_ws_cal_strobe  <= apb_pstrb;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT RING
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q <= '0;
    end else if (wr_ring_base) begin
      ring_base_q <= merged[31:9];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size_q   <= '0;
      ring_rd_ptr_q <= '0;
    end else if (wr_ring_size) begin
      ring_size_q   <= merged[15:0];
      ring_rd_ptr_q <= '0;
    end else if (wr_ring_rd_ptr) begin
      ring_rd_ptr_q <= merged[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rpt_ring_clear <= 1'b0;
    end else begin
      ctl_rpt_ring_clear <= wr_ring_size;
    end
  end

  assign ctl_rpt_ring_base = {ring_base_q, 9'd0};
  assign ctl_rpt_ring_size = ring_size_q;
  assign ctl_rpt_rd_ptr = ring_rd_ptr_q;

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  assign apb_prdata = (access && !apb_pwrite && mapped) ? register_image : '0;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign ctl_all_enable = enable_q;
  assign ctl_all_soft_reset = soft_reset_q;

  // The ingress ports see the write in its access phase, so their tready is already low in the
  // first cycle of the soft reset.
  assign ctl_ing_soft_request = soft_reset_start;
  assign ctl_all_static = '{
          ant64: ant64_q,
          n_prb: n_prb_q,
          scs30: scs30_q,
          dl_advance: dl_advance_q,
          pulse_offset: pulse_offset_q
      };
  assign ctl_all_ant_change = ant_change_s1;
  assign ctl_tim_pulse_window = pulse_window_q;
  assign ctl_tim_epoch_cfg = shadow_q;
  assign ctl_tim_commit_req = commit_req_q;

  for (genvar slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) begin : g_table_slot
    for (genvar symbol = 0; symbol < SYMBOLS_PER_SLOT; symbol++) begin : g_table_symbol
      assign ctl_tim_sym_table[slot][symbol] = symtab_q[slot][2*symbol+:2];
    end
  end

endmodule
