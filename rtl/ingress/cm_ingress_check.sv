// Tag checks of assembled UL vectors and detection of symbols that end short.
module cm_ingress_check
  import cm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic [8:0] n_prb,

    input logic                     tim_ing_ul_sym_start,
    input logic      [  SLOT_W-1:0] tim_ing_ul_slot,
    input logic      [SYMBOL_W-1:0] tim_ing_ul_symbol,
    input cm_epoch_t                tim_all_ul_epoch_cur,
    input cm_epoch_t                tim_all_ul_epoch_next,

    input logic                     vector_valid_s2,
    input cm_tag_t                  vector_tag_s2,
    input logic                     vector_last_s2,
    input logic                     vector_restart_s2,
    input logic                     position_valid_s2,
    input logic    [    SLOT_W-1:0] position_slot_s2,
    input logic    [  SYMBOL_W-1:0] position_symbol_s2,
    input logic    [ABS_SLOT_W-1:0] position_abs_slot_s2,

    output logic check_pass_s3,
    output logic check_fail_s3,
    output logic short_symbol
);

  localparam int unsigned CLOSE_DELAY = 16;  // cycles from symbol start to the short-symbol check
  localparam int unsigned TIMER_W = $clog2(CLOSE_DELAY + 1);

  // ---------------------------------------------------------------------------
  // LAST SUBCARRIER
  // ---------------------------------------------------------------------------
  logic [SUBCARRIER_W-1:0] last_subcarrier;

  // Static setting, so one register stage is enough
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_subcarrier <= '0;
    end else begin
      last_subcarrier <= (SUBCARRIER_W'(n_prb) << 3) + (SUBCARRIER_W'(n_prb) << 2) - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic                    have_previous;
  logic [      SLOT_W-1:0] previous_slot;
  logic [    SYMBOL_W-1:0] previous_symbol;
  logic [   SUBBAND_W-1:0] previous_subband;
  logic [SUBCARRIER_W-1:0] next_subcarrier;
  logic                    symbol_open;

  logic                    new_symbol;
  logic [SUBCARRIER_W-1:0] expected_subcarrier;
  logic [  ABS_SLOT_W-1:0] epoch_distance;
  logic [             2:0] n_subband;
  logic                    position_ok;
  logic                    order_ok;
  logic                    range_ok;
  logic                    last_ok;
  logic                    subband_ok;
  logic                    vector_ok;

  always_comb begin
    new_symbol = !have_previous || vector_restart_s2 || vector_tag_s2.slot != previous_slot ||
        vector_tag_s2.symbol != previous_symbol;
    expected_subcarrier = new_symbol ? '0 : next_subcarrier;

    // Epoch of the vector's own slot, wrap safe
    epoch_distance = position_abs_slot_s2 - tim_all_ul_epoch_next.first_slot;
    n_subband = epoch_distance[ABS_SLOT_W-1] ? tim_all_ul_epoch_cur.cfg.n_subband :
        tim_all_ul_epoch_next.cfg.n_subband;

    position_ok = position_valid_s2 && vector_tag_s2.slot == position_slot_s2 &&
        vector_tag_s2.symbol == position_symbol_s2;
    order_ok = vector_tag_s2.subcarrier == expected_subcarrier;
    range_ok = vector_tag_s2.subcarrier <= last_subcarrier;
    last_ok = vector_last_s2 == (vector_tag_s2.subcarrier == last_subcarrier);
    subband_ok = {1'b0, vector_tag_s2.subband} < n_subband &&
        (new_symbol || vector_tag_s2.subband >= previous_subband);
    vector_ok = position_ok && order_ok && range_ok && last_ok && subband_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pass_s3 <= 1'b0;
      check_fail_s3 <= 1'b0;
    end else begin
      check_pass_s3 <= vector_valid_s2 && !soft_reset && vector_ok;
      check_fail_s3 <= vector_valid_s2 && !soft_reset && !vector_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // SYMBOL STATE
  // ---------------------------------------------------------------------------
  logic [TIMER_W-1:0] close_timer;
  logic               close_check;
  logic               short_by_vector;
  logic               short_by_timer;

  assign close_check = close_timer == TIMER_W'(1);
  assign short_by_vector = vector_valid_s2 && new_symbol && symbol_open;
  // A vector at the check in the same cycle decides on its own
  assign short_by_timer = close_check && !vector_valid_s2 && symbol_open &&
      (previous_slot != tim_ing_ul_slot || previous_symbol != tim_ing_ul_symbol);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_previous <= 1'b0;
      symbol_open   <= 1'b0;
      close_timer   <= '0;
      short_symbol  <= 1'b0;
    end else if (soft_reset) begin
      have_previous <= 1'b0;
      symbol_open   <= 1'b0;
      close_timer   <= '0;
      short_symbol  <= 1'b0;
    end else begin
      if (vector_valid_s2) begin
        have_previous <= 1'b1;
        symbol_open   <= !vector_last_s2;
      end else if (short_by_timer) begin
        symbol_open <= 1'b0;
      end

      if (tim_ing_ul_sym_start) close_timer <= TIMER_W'(CLOSE_DELAY);
      else if (close_timer != '0) close_timer <= close_timer - 1'b1;

      short_symbol <= short_by_vector || short_by_timer;
    end
  end

  always_ff @(posedge clk) begin
    if (vector_valid_s2) begin
      previous_slot    <= vector_tag_s2.slot;
      previous_symbol  <= vector_tag_s2.symbol;
      previous_subband <= vector_tag_s2.subband;
      next_subcarrier  <= vector_tag_s2.subcarrier + 1'b1;
    end
  end

endmodule
