// Assertions for cm_track, bound into every instance.
module cm_track_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned BEAT_INDEX_W = 9
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctl_all_soft_reset,
    input logic                            seq_trk_warm,
    input logic                            seq_trk_wb_start,
    input logic                            nrm_trk_load_valid,
    input cm_jac_load_t                    nrm_trk_load,
    input logic                            nrm_trk_start,
    input logic         [             3:0] nrm_trk_sweeps,
    input logic                            trk_jac_load_valid,
    input cm_jac_load_t                    trk_jac_load,
    input logic                            trk_jac_start,
    input logic         [             3:0] trk_jac_sweeps,
    input logic                            trk_jac_warm,
    input logic                            trk_seq_wb_done,
    input logic                            trk_idle,
    input logic                            wb_active,
    input logic                            issue,
    input logic                            soft_reset_s1,
    input logic                            store_en,
    input logic                            store_we,
    input logic                            capture_beat,
    input logic         [BEAT_INDEX_W-1:0] capture_count
);

  localparam int unsigned P = N_ANT / JAC_BLOCK;
  localparam int unsigned BEATS = JAC_LOAD_LANES * P * (P + 1) / 2;
  localparam int unsigned PASS_ROWS = N_ANT / JAC_LOAD_LANES;
  localparam int unsigned PASSES = (P * (P + 1) / 2) * (JAC_LOAD_LANES / PASS_ROWS);
  localparam int unsigned START_DELAY = N_ANT * N_ANT + PASSES * N_ANT + PASS_ROWS + 18;
  localparam int unsigned COUNT_W = 16;

  // Beat index of (row, col_group) in the normalizer's order
  function automatic int unsigned beat_index(input int unsigned row, input int unsigned group);
    int unsigned index;
    index = 0;
    for (int unsigned r = 0; r < N_ANT; r++) begin
      if (r < row) index += P - r / JAC_BLOCK;
    end
    return index + group - row / JAC_BLOCK;
  endfunction

  // ---------------------------------------------------------------------------
  // JOB BOOKKEEPING
  // ---------------------------------------------------------------------------
  logic               job_open;  // warm beats taken, no Jacobi start yet
  logic               transform;  // between the normalizer's start and ours
  logic [COUNT_W-1:0] absorbed;
  logic [COUNT_W-1:0] emitted;
  logic [COUNT_W-1:0] since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open    <= 1'b0;
      transform   <= 1'b0;
      absorbed    <= '0;
      emitted     <= '0;
      since_start <= '0;
    end else if (ctl_all_soft_reset) begin
      job_open    <= 1'b0;
      transform   <= 1'b0;
      absorbed    <= '0;
      emitted     <= '0;
      since_start <= '0;
    end else if (seq_trk_warm && trk_jac_start) begin
      job_open    <= 1'b0;
      transform   <= 1'b0;
      absorbed    <= '0;
      emitted     <= '0;
      since_start <= '0;
    end else begin
      if (seq_trk_warm && nrm_trk_load_valid) begin
        job_open <= 1'b1;
        absorbed <= absorbed + COUNT_W'(1);
      end
      if (seq_trk_warm && trk_jac_load_valid) emitted <= emitted + COUNT_W'(1);
      if (seq_trk_warm && nrm_trk_start) begin
        transform   <= 1'b1;
        since_start <= COUNT_W'(1);
      end else if (transform) begin
        since_start <= since_start + COUNT_W'(1);
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || ctl_all_soft_reset);

  // ---------------------------------------------------------------------------
  // V STORE
  // ---------------------------------------------------------------------------
  a_store_write_outside_phase :
  assert property (store_en && store_we |-> !issue)
  else $error("V store written while a transform phase reads it");

  a_store_access_in_use :
  assert property (store_en |-> issue || wb_active)
  else $error("V store accessed outside the phases and the write-back");

  a_store_quiet_after_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |=> !(store_en && store_we))
  else $error("V store written after a soft reset");

  a_wb_start_idle :
  assert property (seq_trk_wb_start |-> trk_idle)
  else $error("write-back requested while the transform is busy");

  a_wb_done_pulse :
  assert property (trk_seq_wb_done |=> !trk_seq_wb_done)
  else $error("write-back done longer than one cycle");

  // Single-expression forms for the formal proof
  always @(posedge clk) begin
    f_store_write_outside_phase : assert (!rst_n || !(store_en && store_we && issue));
    f_store_access_in_use : assert (!rst_n || !store_en || issue || wb_active);
    f_store_phase_exclusive : assert (!rst_n || !(issue && wb_active));
    f_store_write_after_soft_reset : assert (!rst_n || !(store_en && store_we && soft_reset_s1));
  end

  // ---------------------------------------------------------------------------
  // WARM JOB
  // ---------------------------------------------------------------------------
  a_beat_order :
  assert property (capture_beat |-> 32'(capture_count) == beat_index(
      32'(nrm_trk_load.row), 32'(nrm_trk_load.col_group)
  ))
  else $error("normalizer beat (%0d, %0d) out of order", nrm_trk_load.row, nrm_trk_load.col_group);

  a_beats_per_job :
  assert property (seq_trk_warm && nrm_trk_start |-> absorbed == COUNT_W'(BEATS))
  else $error("warm job took %0d beats instead of %0d", $sampled(absorbed), BEATS);

  a_beats_given :
  assert property (seq_trk_warm && trk_jac_start |-> emitted == COUNT_W'(BEATS))
  else $error("warm job gave %0d beats instead of %0d", $sampled(emitted), BEATS);

  a_start_once :
  assert property (seq_trk_warm && trk_jac_start |-> job_open && transform)
  else $error("Jacobi start outside a warm job or given twice");

  a_start_fixed :
  assert property (seq_trk_warm && trk_jac_start |-> since_start == COUNT_W'(START_DELAY))
  else
    $error(
        "Jacobi start %0d cycles after the normalizer's, not %0d",
        $sampled(
            since_start
        ),
        START_DELAY
    );

  a_start_due :
  assert property (transform |-> since_start <= COUNT_W'(START_DELAY))
  else $error("warm job gave no Jacobi start");

  a_warm_held :
  assert property (!trk_idle && !wb_active |-> seq_trk_warm)
  else $error("warm level dropped during a warm job");

  a_start_after_beats :
  assert property (seq_trk_warm && trk_jac_start |-> !trk_jac_load_valid && $past(
      trk_jac_load_valid
  ))
  else $error("Jacobi start not right after the last beat");

  a_start_fields :
  assert property (seq_trk_warm && trk_jac_start |->
      trk_jac_warm && trk_jac_sweeps >= 4'd1 && trk_jac_sweeps <= 4'd3)
  else $error("warm start with sweep count %0d", trk_jac_sweeps);

  // ---------------------------------------------------------------------------
  // COLD JOB
  // ---------------------------------------------------------------------------
  a_cold_pass_through :
  assert property (!seq_trk_warm |->
      trk_jac_load_valid == nrm_trk_load_valid && trk_jac_start == nrm_trk_start &&
      trk_jac_sweeps == nrm_trk_sweeps && !trk_jac_warm)
  else $error("cold job not passed through");

  a_cold_pass_beat :
  assert property (!seq_trk_warm && nrm_trk_load_valid |-> trk_jac_load == nrm_trk_load)
  else $error("cold beat changed on its way through");

endmodule

bind cm_track cm_track_chk #(
    .N_ANT       (N_ANT),
    .BEAT_INDEX_W(BEAT_INDEX_W)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .seq_trk_warm      (seq_trk_warm),
    .seq_trk_wb_start  (seq_trk_wb_start),
    .nrm_trk_load_valid(nrm_trk_load_valid),
    .nrm_trk_load      (nrm_trk_load),
    .nrm_trk_start     (nrm_trk_start),
    .nrm_trk_sweeps    (nrm_trk_sweeps),
    .trk_jac_load_valid(trk_jac_load_valid),
    .trk_jac_load      (trk_jac_load),
    .trk_jac_start     (trk_jac_start),
    .trk_jac_sweeps    (trk_jac_sweeps),
    .trk_jac_warm      (trk_jac_warm),
    .trk_seq_wb_done   (trk_seq_wb_done),
    .trk_idle          (trk_idle),
    .wb_active         (wb_active),
    .issue             (issue),
    .soft_reset_s1     (soft_reset_s1),
    .store_en          (store_en),
    .store_we          (store_we),
    .capture_beat      (capture_beat),
    .capture_count     (capture_count)
);
