// Flush properties of the job sequencer at a disable, bound into the V valid proof harness.
module cm_vvalid_flush_sva
  import cm_pkg::*;
(
    input logic                                      clk,
    input logic                                      init,
    input logic                                      ctl_all_enable,
    input logic                                      ctl_all_soft_reset,
    input logic                                      seq_cov_occ_take,
    input logic                                      seq_cov_avg_start,
    input logic                                      seq_nrm_start,
    input logic                                      seq_sel_start,
    input logic                                      seq_trk_wb_start,
    input logic                                      job_running,
    input logic [                               2:0] seq_state,
    input logic [                   SUBBAND_MAX-1:0] vvalid,
    input logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] count
);

  localparam logic [2:0] STATE_IDLE = 3'd0;

  // PREVIOUS CYCLE
  logic                                      enable_d1 = 1'b0;
  logic                                      soft_reset_d1 = 1'b0;
  logic                                      stopped_d1 = 1'b0;  // disabled or in soft reset
  logic [SUBBAND_MAX-1:0]                    vvalid_d1 = '0;
  logic [SUBBAND_MAX-1:0][TRK_REFRESH_W-1:0] count_d1 = '0;
  logic                                      disabled;

  always_ff @(posedge clk) begin
    enable_d1     <= ctl_all_enable;
    soft_reset_d1 <= ctl_all_soft_reset;
    stopped_d1    <= !ctl_all_enable || ctl_all_soft_reset;
    vvalid_d1     <= vvalid;
    count_d1      <= count;
  end

  assign disabled = !ctl_all_enable && !ctl_all_soft_reset;

  // ENVIRONMENT
  // The control clears the enable only together with the first cycle of a soft reset, or inside one
  always_comb begin
    if (!init && enable_d1 && !ctl_all_enable) begin
      assume (ctl_all_soft_reset || soft_reset_d1);
    end
  end

  // PROPERTIES
  // Once the flush is over and the block is still disabled, the sequencer is idle and starts nothing, and no
  // V valid flag or count moves in a cycle after a disabled or soft reset cycle. With the pdr engine a pass is
  // unbounded.
  always_comb begin
    if (!init) begin
      if (disabled) begin
        a_flush_idle : assert (seq_state == STATE_IDLE && !job_running);
        a_flush_no_start :
        assert (!seq_cov_occ_take && !seq_cov_avg_start && !seq_nrm_start && !seq_sel_start && !seq_trk_wb_start);
      end
      if (seq_cov_occ_take) begin
        a_take_enabled : assert (enable_d1 && !soft_reset_d1);
      end
      if (stopped_d1) begin
        a_flush_vvalid_no_set : assert ((vvalid & ~vvalid_d1) == '0);
        a_flush_count_kept : assert (count == count_d1);
      end
    end
  end

endmodule

bind cm_vvalid_formal cm_vvalid_flush_sva u_cm_vvalid_flush_sva (
    .clk               (clk),
    .init              (init),
    .ctl_all_enable    (ctl_all_enable),
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .seq_cov_occ_take  (seq_cov_occ_take),
    .seq_cov_avg_start (seq_cov_avg_start),
    .seq_nrm_start     (seq_nrm_start),
    .seq_sel_start     (seq_sel_start),
    .seq_trk_wb_start  (seq_trk_wb_start),
    .job_running       (u_seq.u_cm_vvalid_sva.job_running),
    .seq_state         (u_seq.state),
    .vvalid            (u_seq.vvalid),
    .count             (u_seq.count)
);
