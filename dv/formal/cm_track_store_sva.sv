// V store access properties of the tracking transform, bound for simulation.
module cm_track_store_sva
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT        = 64,
    localparam int unsigned ROW_ADDR_W   = $clog2(N_ANT),
    localparam int unsigned STORE_ADDR_W = SUBBAND_W + ROW_ADDR_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ctl_all_soft_reset,
    input logic                    seq_trk_warm,
    input logic [   SUBBAND_W-1:0] seq_trk_subband,
    input logic                    nrm_trk_load_valid,
    input logic                    nrm_trk_start,
    input logic                    trk_jac_start,
    input logic                    seq_trk_wb_start,
    input logic                    trk_seq_wb_done,
    input logic                    issue,
    input logic                    wb_active,
    input logic                    wb_write_s3,
    input logic                    soft_reset_s1,
    input logic                    store_en,
    input logic                    store_we,
    input logic [STORE_ADDR_W-1:0] store_addr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic                 store_read;
  logic                 store_write;
  logic [SUBBAND_W-1:0] store_subband;

  assign store_read    = store_en && !store_we;
  assign store_write   = store_en && store_we;
  assign store_subband = store_addr[STORE_ADDR_W-1-:SUBBAND_W];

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

  // UNIT
  a_store_one_access :
  assert property (!(issue && wb_write_s3))
  else $error("V store read and write-back write in one cycle");

  a_store_write_in_wback :
  assert property (store_write |-> wb_active)
  else $error("V store written outside the write-back");

  a_store_read_in_phase :
  assert property (store_read |-> issue)
  else $error("V store read outside the transform phases");

  a_store_access_in_use :
  assert property (store_en |-> issue || wb_active)
  else $error("V store accessed outside the phases and the write-back");

  a_store_quiet_after_soft_reset :
  assert property (!(store_write && soft_reset_s1))
  else $error("V store written in the cycle after a soft reset");

  // PORTS
  a_no_write_in_job :
  assert property (!(store_write && job_open))
  else $error("V store written during a warm job");

  a_write_in_window :
  assert property (store_write |-> wb_open && store_subband == window_subband)
  else $error("V store write outside a write-back of subband %0d", window_subband);

  a_read_in_window :
  assert property (store_read |-> job_open && store_subband == window_subband)
  else $error("V store read outside a warm job of subband %0d", window_subband);

endmodule

bind cm_track cm_track_store_sva #(
    .N_ANT(N_ANT)
) u_cm_track_store_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .seq_trk_warm      (seq_trk_warm),
    .seq_trk_subband   (seq_trk_subband),
    .nrm_trk_load_valid(nrm_trk_load_valid),
    .nrm_trk_start     (nrm_trk_start),
    .trk_jac_start     (trk_jac_start),
    .seq_trk_wb_start  (seq_trk_wb_start),
    .trk_seq_wb_done   (trk_seq_wb_done),
    .issue             (issue),
    .wb_active         (wb_active),
    .wb_write_s3       (wb_write_s3),
    .soft_reset_s1     (soft_reset_s1),
    .store_en          (store_en),
    .store_we          (store_we),
    .store_addr        (store_addr)
);
