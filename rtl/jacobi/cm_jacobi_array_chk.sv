// Bound assertions for the Jacobi array sequencer and its load, start and done handshakes.
module cm_jacobi_array_chk #(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned STEP_CYCLES = 63,
    parameter int unsigned CYCLE_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ctl_all_enable,
    input logic               ctl_all_soft_reset,
    input logic               nrm_jac_load_valid,
    input logic               nrm_jac_start,
    input logic [        3:0] nrm_jac_sweeps,
    input logic               trk_jac_warm,
    input logic               start_accept,
    input logic               jac_busy,
    input logic               jac_sel_done,
    input logic               jac_seq_loss,
    input logic [N_ANT/8-1:0] diag_trip,
    input logic               busy_q,
    input logic               tail_q,
    input logic               done_q,
    input logic [CYCLE_W-1:0] step_cycle_q,
    input logic               rot_capture,
    input logic [N_ANT/8-1:0] diag_rot_valid,
    input logic               eig_jac_step_done
);

  localparam int unsigned STEP_BUDGET = 72;

  initial begin
    assert (STEP_CYCLES <= STEP_BUDGET)
    else $error("step of %0d cycles exceeds the budget of %0d", STEP_CYCLES, STEP_BUDGET);
  end

  // HANDSHAKES
  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_jac_start |-> !busy_q)
  else $error("start while a job runs");

  sweep_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept && !trk_jac_warm |-> (nrm_jac_sweeps >= 4'd4 && nrm_jac_sweeps <= 4'd10))
  else $error("sweep count %0d outside 4 to 10", nrm_jac_sweeps);

  warm_sweep_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept && trk_jac_warm |-> (nrm_jac_sweeps >= 4'd1 && nrm_jac_sweeps <= 4'd3))
  else $error("warm sweep count %0d outside 1 to 3", nrm_jac_sweeps);

  load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_jac_load_valid |-> !busy_q)
  else $error("load beat while a job runs");

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> !done_q)
  else $error("done longer than one cycle");

  done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |-> busy_q && tail_q)
  else $error("done outside the end of a job");

  busy_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !done_q && !ctl_all_soft_reset |=> busy_q)
  else $error("job ended without done or soft reset");

  // SEQUENCER
  step_cycle_range :
  assert property (@(posedge clk) disable iff (!rst_n) step_cycle_q < CYCLE_W'(STEP_CYCLES))
  else $error("step cycle counter out of range");

  rotation_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) rot_capture |-> &diag_rot_valid)
  else $error("rotation capture without a diagonal processor result");

  // TRACKING LOSS
  // Own copy of the loss flag, kept from the ports and the trip outputs of the diagonal processors
  logic job_start;
  logic job_open;
  logic job_warm;
  logic trip_seen;
  logic loss_shown;
  logic loss_at_done;

  assign job_start = nrm_jac_start && ctl_all_enable && !ctl_all_soft_reset && !jac_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      job_warm     <= 1'b0;
      trip_seen    <= 1'b0;
      loss_shown   <= 1'b0;
      loss_at_done <= 1'b0;
    end else if (job_start) begin
      job_open   <= 1'b1;
      job_warm   <= trk_jac_warm;
      trip_seen  <= 1'b0;
      loss_shown <= 1'b0;
    end else begin
      if (job_open && job_warm && |diag_trip) trip_seen <= 1'b1;
      if (jac_sel_done || ctl_all_soft_reset) job_open <= 1'b0;
      if (jac_sel_done) begin
        loss_shown   <= 1'b1;
        loss_at_done <= jac_seq_loss;
      end
    end
  end

  loss_at_job_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_sel_done |-> jac_seq_loss == (job_warm && trip_seen))
  else $error("loss flag %0b at done, expected %0b", $sampled(jac_seq_loss), $sampled(job_warm && trip_seen));

  loss_cleared_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !jac_seq_loss)
  else $error("loss flag not cleared by the start");

  loss_cold :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && !job_warm |-> !jac_seq_loss)
  else $error("loss flag set in a cold job");

  loss_held :
  assert property (@(posedge clk) disable iff (!rst_n) loss_shown |-> jac_seq_loss == loss_at_done)
  else $error("loss flag changed between done and the next start");

  trip_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) |diag_trip |-> job_open && !jac_sel_done)
  else $error("trip outside the rotations of a job");

  eig_step_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) eig_jac_step_done |-> busy_q)
  else $error("eigenvector step finished outside a job");

endmodule

bind cm_jacobi_array cm_jacobi_array_chk #(
    .N_ANT      (N_ANT),
    .STEP_CYCLES(STEP_CYCLES),
    .CYCLE_W    (CYCLE_W)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_all_enable    (ctl_all_enable),
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .nrm_jac_load_valid(nrm_jac_load_valid),
    .nrm_jac_start     (nrm_jac_start),
    .nrm_jac_sweeps    (nrm_jac_sweeps),
    .trk_jac_warm      (trk_jac_warm),
    .start_accept      (start_accept),
    .jac_busy          (jac_busy),
    .jac_sel_done      (jac_sel_done),
    .jac_seq_loss      (jac_seq_loss),
    .diag_trip         (diag_trip),
    .busy_q            (busy_q),
    .tail_q            (tail_q),
    .done_q            (done_q),
    .step_cycle_q      (step_cycle_q),
    .rot_capture       (rot_capture),
    .diag_rot_valid    (diag_rot_valid),
    .eig_jac_step_done (eig_jac_step_done)
);
