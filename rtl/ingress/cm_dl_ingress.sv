// DL ingress: layer-vector port with tag checks and a small buffer in front of the MAC array.
module cm_dl_ingress
  import cm_pkg::*;
#(
    parameter int unsigned N_BEAM = 16,
    parameter int unsigned BUFFER_DEPTH = 8,  // vectors, including those still in the checks
    localparam int unsigned LAYER_W = N_BEAM * CPX_W,
    localparam int unsigned CREDIT_W = $clog2(BUFFER_DEPTH + 1)
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ctl_all_enable,
    input logic           ctl_all_soft_reset,
    input logic           ctl_ing_soft_request,
    input cm_static_cfg_t ctl_all_static,

    // DL port
    input  logic               s_dl_tvalid,
    output logic               s_dl_tready,
    input  logic [LAYER_W-1:0] s_dl_tdata,
    input  logic [  TAG_W-1:0] s_dl_tuser,
    input  logic               s_dl_tlast,

    // Timing
    input logic                          tim_ing_dl_valid,
    input logic                          tim_ing_dl_sym_start,
    input logic         [    SLOT_W-1:0] tim_ing_dl_slot,
    input logic         [  SYMBOL_W-1:0] tim_ing_dl_symbol,
    input logic         [ABS_SLOT_W-1:0] tim_ing_dl_abs_slot,
    input cm_sym_type_e                  tim_ing_dl_sym_type,
    input logic                          tim_ing_dl_hold,
    input cm_epoch_t                     tim_all_ul_epoch_cur,
    input cm_epoch_t                     tim_all_ul_epoch_next,
    input logic                          tim_all_realign,

    // MAC array
    output logic                                 dl_mac_vec_valid,
    input  logic                                 mac_dl_vec_ready,
    output cm_vec_desc_t                         dl_mac_vec_desc,
    output logic         [N_BEAM-1:0][CPX_W-1:0] dl_mac_vec_data,

    // Control
    output cm_alarm_t ing_ctl_dl_alarm,
    output logic      ing_ctl_dl_quiet
);

  localparam int unsigned DESC_W = $bits(cm_vec_desc_t);

  typedef struct packed {
    logic                  valid;
    logic [SLOT_W-1:0]     slot;
    logic [SYMBOL_W-1:0]   symbol;
    logic [ABS_SLOT_W-1:0] abs_slot;
    cm_sym_type_e          sym_type;
    logic                  restart;   // first beat since a realignment
  } position_t;

  logic unused_static;

  assign unused_static = ^{
      ctl_all_static.ant64,
      ctl_all_static.scs30,
      ctl_all_static.dl_advance,
      ctl_all_static.pulse_offset
  };

  // ---------------------------------------------------------------------------
  // CYCLE COUNTER
  // ---------------------------------------------------------------------------
  // Same reset and increment as the UL ingress counter, so the stamps agree
  logic [STAMP_W-1:0] cycle_count;
  logic               soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count   <= '0;
      soft_reset_s1 <= 1'b0;
    end else begin
      cycle_count   <= cycle_count + 1'b1;
      soft_reset_s1 <= ctl_all_soft_reset;
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS AND TREADY
  // ---------------------------------------------------------------------------
  // Every taken beat holds one credit until it leaves the buffer or fails a
  // check, so the buffer can never overflow. tready is registered and looks
  // at the count after this cycle's take, failure and hand-off.
  logic                take;
  logic                check_pass_s2;
  logic                check_fail_s2;
  logic                hand_off;
  logic [CREDIT_W-1:0] credits_used;
  logic [CREDIT_W-1:0] credits_used_next;

  assign take = s_dl_tvalid && s_dl_tready;
  assign hand_off = dl_mac_vec_valid && mac_dl_vec_ready;
  assign credits_used_next = credits_used + CREDIT_W'(take) - CREDIT_W'(check_fail_s2) -
      CREDIT_W'(hand_off);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
      s_dl_tready  <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      credits_used <= '0;
      s_dl_tready  <= 1'b0;
    end else begin
      credits_used <= credits_used_next;
      s_dl_tready  <= ctl_all_enable && !ctl_ing_soft_request && !tim_ing_dl_hold &&
          credits_used_next < CREDIT_W'(BUFFER_DEPTH);
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic                    beat_valid_s1;
  logic      [LAYER_W-1:0] beat_data_s1;
  cm_tag_t                 beat_tag_s1;
  logic                    beat_last_s1;
  logic      [STAMP_W-1:0] beat_stamp_s1;
  position_t               position_s1;
  logic                    realign_pending;

  // Realignment mark for the next beat taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_pending <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      realign_pending <= 1'b0;
    end else begin
      realign_pending <= (realign_pending || tim_all_realign) && !take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= take && !ctl_all_soft_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_data_s1         <= s_dl_tdata;
      beat_tag_s1          <= cm_tag_t'(s_dl_tuser);
      beat_last_s1         <= s_dl_tlast;
      beat_stamp_s1        <= cycle_count;
      position_s1.valid    <= tim_ing_dl_valid;
      position_s1.slot     <= tim_ing_dl_slot;
      position_s1.symbol   <= tim_ing_dl_symbol;
      position_s1.abs_slot <= tim_ing_dl_abs_slot;
      position_s1.sym_type <= tim_ing_dl_sym_type;
      position_s1.restart  <= realign_pending || tim_all_realign;
    end
  end

  // ---------------------------------------------------------------------------
  // TAG CHECKS
  // ---------------------------------------------------------------------------
  // The UL check unit runs unchanged against the DL position. Its stage
  // names count from the UL deskew, one stage ahead of this pipeline.
  logic short_symbol;

  cm_ingress_check u_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soft_reset           (ctl_all_soft_reset),
      .n_prb                (ctl_all_static.n_prb),
      .tim_ing_ul_sym_start (tim_ing_dl_sym_start),
      .tim_ing_ul_slot      (tim_ing_dl_slot),
      .tim_ing_ul_symbol    (tim_ing_dl_symbol),
      .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .vector_valid_s2      (beat_valid_s1),
      .vector_tag_s2        (beat_tag_s1),
      .vector_last_s2       (beat_last_s1),
      .vector_restart_s2    (position_s1.restart),
      .position_valid_s2    (position_s1.valid),
      .position_slot_s2     (position_s1.slot),
      .position_symbol_s2   (position_s1.symbol),
      .position_abs_slot_s2 (position_s1.abs_slot),
      .check_pass_s3        (check_pass_s2),
      .check_fail_s3        (check_fail_s2),
      .short_symbol         (short_symbol)
  );

  // ---------------------------------------------------------------------------
  // VECTOR BUFFER
  // ---------------------------------------------------------------------------
  cm_vec_desc_t                      vector_desc_s2;
  logic         [       LAYER_W-1:0] vector_data_s2;
  logic                              buffer_ready;
  logic                              buffer_valid;
  logic         [DESC_W+LAYER_W-1:0] buffer_word;

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      vector_desc_s2 <= '{
          tag: beat_tag_s1,
          last: beat_last_s1,
          sym_type: position_s1.sym_type,
          abs_slot: position_s1.abs_slot,
          arrival: beat_stamp_s1
      };
      vector_data_s2 <= beat_data_s1;
    end
  end

  cm_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(DESC_W + LAYER_W)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctl_all_soft_reset),
      .in_valid (check_pass_s2 && buffer_ready),
      .in_ready (buffer_ready),
      .in_data  ({vector_desc_s2, vector_data_s2}),
      .out_valid(buffer_valid),
      .out_ready(mac_dl_vec_ready && !ctl_all_soft_reset),
      .out_data (buffer_word)
  );

  assign dl_mac_vec_valid = buffer_valid && !ctl_all_soft_reset;
  assign dl_mac_vec_desc  = cm_vec_desc_t'(buffer_word[LAYER_W+:DESC_W]);
  assign dl_mac_vec_data  = buffer_word[LAYER_W-1:0];

  // ---------------------------------------------------------------------------
  // ALARMS AND QUIET
  // ---------------------------------------------------------------------------
  logic tag_error_pulse;
  logic underrun_pulse;

  cm_ingress_alarm #(
      .EVENT_W(1)
  ) u_tag_error_alarm (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(ctl_all_soft_reset),
      .events    (check_fail_s2),
      .pulse     (tag_error_pulse)
  );

  cm_ingress_alarm #(
      .EVENT_W(1)
  ) u_underrun_alarm (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(ctl_all_soft_reset),
      .events    (short_symbol),
      .pulse     (underrun_pulse)
  );

  always_comb begin
    ing_ctl_dl_alarm              = '0;
    ing_ctl_dl_alarm.dl_tag_error = tag_error_pulse;
    ing_ctl_dl_alarm.dl_underrun  = underrun_pulse;
  end

  // Everything is flushed in the first soft reset cycle
  assign ing_ctl_dl_quiet = ctl_all_soft_reset && soft_reset_s1;

endmodule
