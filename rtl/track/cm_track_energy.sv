// Sum of the masked diagonal entries of A0 from the beats of a warm job, the previous subspace's energy.
module cm_track_energy
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ctl_all_soft_reset,
    input  logic                            trk_jac_load_valid,
    input  cm_jac_load_t                    trk_jac_load,
    input  logic                            trk_jac_start,
    input  logic                            trk_jac_warm,
    input  logic         [       N_ANT-1:0] seq_trk_mask,
    output logic signed  [TRK_ENERGY_W-1:0] trk_sel_energy
);

  localparam int unsigned ROW_W = $clog2(N_ANT);
  localparam int unsigned LANE_W = $clog2(JAC_LOAD_LANES);

  // ---------------------------------------------------------------------------
  // DIAGONAL ENTRY OF A BEAT
  // ---------------------------------------------------------------------------
  logic                      beat_warm;
  logic                      beat_diagonal;
  logic        [  ROW_W-1:0] beat_row;
  logic        [ LANE_W-1:0] beat_lane;
  logic                      sum_open;  // a beat has been taken since the last start
  logic                      term_valid_s1;
  logic                      term_first_s1;
  logic signed [JAC_A_W-1:0] term_s1;

  assign beat_warm = trk_jac_load_valid && trk_jac_warm && !ctl_all_soft_reset;
  assign beat_row = ROW_W'(trk_jac_load.row);
  assign beat_lane = LANE_W'(trk_jac_load.row);
  assign beat_diagonal = (32'(trk_jac_load.row) < N_ANT) &&
      (trk_jac_load.col_group == trk_jac_load.row[5:3]) && seq_trk_mask[beat_row];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_open      <= 1'b0;
      term_valid_s1 <= 1'b0;
    end else begin
      term_valid_s1 <= beat_warm;
      if (ctl_all_soft_reset || trk_jac_start) sum_open <= 1'b0;
      else if (beat_warm) sum_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_warm) begin
      term_first_s1 <= !sum_open;
      term_s1       <= beat_diagonal ? trk_jac_load.entry[beat_lane].re : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // SUM
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_sel_energy <= '0;
    end else if (term_valid_s1) begin
      trk_sel_energy <= (term_first_s1 ? '0 : trk_sel_energy) + TRK_ENERGY_W'(term_s1);
    end
  end

endmodule
