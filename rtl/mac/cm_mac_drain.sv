// Drain registers of the covariance accumulators, shifted out in entry order.
module cm_mac_drain
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    localparam int unsigned N_ROW = N_ANT / 4,
    localparam int unsigned N_COL = N_ANT / 2,
    localparam int unsigned LANES = 16,
    localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2,
    localparam int unsigned BEATS = (ENTRIES + LANES - 1) / LANES,
    localparam int unsigned ENTRY_W = 2 * MAC_ACC_W,
    localparam int unsigned BEAT_CNT_W = $clog2(BEATS + 1)
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         ctl_all_soft_reset,
    input  logic                                                         swap,
    input  logic [ SUBBAND_W-1:0]                                        swap_subband,
    input  logic [ABS_SLOT_W-1:0]                                        swap_abs_slot,
    input  logic [           3:0][  N_ROW-1:0][N_COL-1:0][MAC_ACC_W-1:0] acc_re,
    input  logic [           3:0][  N_ROW-1:0][N_COL-1:0][MAC_ACC_W-1:0] acc_im,
    output logic                                                         drain_busy,
    output logic                                                         drain_done,
    output logic                                                         mac_cov_drain_valid,
    input  logic                                                         cov_mac_drain_ready,
    output logic [ SUBBAND_W-1:0]                                        mac_cov_drain_subband,
    output logic [ABS_SLOT_W-1:0]                                        mac_cov_drain_abs_slot,
    output logic [          11:0]                                        mac_cov_drain_entry_base,
    output logic                                                         mac_cov_drain_last,
    output logic [     LANES-1:0][ENTRY_W-1:0]                           mac_cov_drain_entry
);

  // LOAD VALUES IN ENTRY ORDER
  logic [BEATS-1:0][LANES-1:0][ENTRY_W-1:0] load_value;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned ENTRY = beat * LANES + lane;
      if (ENTRY < ENTRIES) begin : g_entry
        localparam int unsigned SLOT = cm_cov_map_table::entry_slot(N_ANT, 12'(ENTRY));
        localparam int unsigned KIND = cm_cov_map_table::entry_kind(N_ANT, 12'(ENTRY));
        localparam int unsigned STEP = SLOT / (N_ROW * N_COL);
        localparam int unsigned ROW = (SLOT / N_COL) % N_ROW;
        localparam int unsigned COL = SLOT % N_COL;
        if (KIND == cm_cov_map_table::KIND_PAIR) begin : g_pair
          assign load_value[beat][lane] = {acc_im[STEP][ROW][COL], acc_re[STEP][ROW][COL]};
        end else if (KIND == cm_cov_map_table::KIND_DIAG_RE) begin : g_diag_re
          assign load_value[beat][lane] = {{MAC_ACC_W{1'b0}}, acc_re[STEP][ROW][COL]};
        end else if (KIND == cm_cov_map_table::KIND_DIAG_IM) begin : g_diag_im
          assign load_value[beat][lane] = {{MAC_ACC_W{1'b0}}, acc_im[STEP][ROW][COL]};
        end
      end else begin : g_pad
        assign load_value[beat][lane] = '0;
      end
    end
  end

  // SHIFT CHAINS
  logic [     BEATS-1:0][LANES-1:0][ENTRY_W-1:0] chain;
  logic [BEAT_CNT_W-1:0]                         beats_left;
  logic [          11:0]                         entry_base;
  logic                                          shift;

  assign shift = mac_cov_drain_valid && cov_mac_drain_ready;

  always_ff @(posedge clk) begin
    if (swap) begin
      chain <= load_value;
    end else if (shift) begin
      chain <= {{(LANES * ENTRY_W) {1'b0}}, chain[BEATS-1:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left <= '0;
      entry_base <= '0;
    end else if (swap) begin
      beats_left <= BEAT_CNT_W'(BEATS);
      entry_base <= '0;
    end else if (shift) begin
      // A soft reset ends the drain after the beat already offered.
      beats_left <= ctl_all_soft_reset ? '0 : beats_left - BEAT_CNT_W'(1);
      entry_base <= entry_base + 12'(LANES);
    end else if (ctl_all_soft_reset && !mac_cov_drain_valid) begin
      beats_left <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_cov_drain_subband  <= '0;
      mac_cov_drain_abs_slot <= '0;
    end else if (swap) begin
      mac_cov_drain_subband  <= swap_subband;
      mac_cov_drain_abs_slot <= swap_abs_slot;
    end
  end

  assign mac_cov_drain_valid      = (beats_left != '0);
  assign mac_cov_drain_last       = (beats_left == BEAT_CNT_W'(1));
  assign mac_cov_drain_entry_base = entry_base;
  assign mac_cov_drain_entry      = chain[0];
  assign drain_busy               = mac_cov_drain_valid;
  assign drain_done               = shift && mac_cov_drain_last;

endmodule
