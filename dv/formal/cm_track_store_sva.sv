// Sequencer order that the V store proof assumes, bound into the tracking transform for simulation.
module cm_track_store_sva
  import cm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctl_all_soft_reset,
    input logic                 seq_trk_warm,
    input logic [SUBBAND_W-1:0] seq_trk_subband,
    input logic                 nrm_trk_load_valid,
    input logic                 nrm_trk_start,
    input logic                 trk_jac_start,
    input logic                 seq_trk_wb_start,
    input logic                 trk_seq_wb_done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // JOB AND WRITE-BACK WINDOWS AT THE PORTS
  logic                 job_open;
  logic                 job_loaded;
  logic                 wb_open;
  logic [SUBBAND_W-1:0] window_subband;
  logic                 job_first_beat;

  assign job_first_beat = seq_trk_warm && nrm_trk_load_valid && !job_open && !wb_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open       <= 1'b0;
      job_loaded     <= 1'b0;
      wb_open        <= 1'b0;
      window_subband <= '0;
    end else if (ctl_all_soft_reset) begin
      job_open   <= 1'b0;
      job_loaded <= 1'b0;
      wb_open    <= 1'b0;
    end else begin
      if (job_first_beat) begin
        job_open       <= 1'b1;
        window_subband <= seq_trk_subband;
      end else if (job_open && trk_jac_start) begin
        job_open   <= 1'b0;
        job_loaded <= 1'b0;
      end
      if (job_open && seq_trk_warm && nrm_trk_start) job_loaded <= 1'b1;
      if (seq_trk_wb_start && !job_open && !wb_open) begin
        wb_open        <= 1'b1;
        window_subband <= seq_trk_subband;
      end else if (trk_seq_wb_done) begin
        wb_open <= 1'b0;
      end
    end
  end

  // SEQUENCER ORDER
  m_wb_start_alone :
  assume property (seq_trk_wb_start |->
      !job_open && !wb_open && !(seq_trk_warm && nrm_trk_load_valid));

  m_no_warm_load_in_wb :
  assume property (wb_open |-> !(seq_trk_warm && (nrm_trk_load_valid || nrm_trk_start)));

  m_job_held :
  assume property (job_open |-> seq_trk_warm && seq_trk_subband == window_subband);

  m_wb_subband_held :
  assume property (wb_open |-> seq_trk_subband == window_subband);

  m_nothing_after_load :
  assume property (job_loaded |-> !nrm_trk_load_valid && !nrm_trk_start);

  m_warm_start_in_job :
  assume property (seq_trk_warm && nrm_trk_start |-> job_open);

endmodule

bind cm_track cm_track_store_sva u_cm_track_store_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .seq_trk_warm      (seq_trk_warm),
    .seq_trk_subband   (seq_trk_subband),
    .nrm_trk_load_valid(nrm_trk_load_valid),
    .nrm_trk_start     (nrm_trk_start),
    .trk_jac_start     (trk_jac_start),
    .seq_trk_wb_start  (seq_trk_wb_start),
    .trk_seq_wb_done   (trk_seq_wb_done)
);
