// Bound assertions for the Jacobi array sequencer and its load, start and done handshakes.
module cm_jacobi_array_chk #(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned STEP_CYCLES = 63,
    parameter int unsigned CYCLE_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ctl_all_soft_reset,
    input logic               nrm_jac_load_valid,
    input logic               nrm_jac_start,
    input logic [        3:0] nrm_jac_sweeps,
    input logic               trk_jac_warm,
    input logic               start_accept,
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
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .nrm_jac_load_valid(nrm_jac_load_valid),
    .nrm_jac_start     (nrm_jac_start),
    .nrm_jac_sweeps    (nrm_jac_sweeps),
    .trk_jac_warm      (trk_jac_warm),
    .start_accept      (start_accept),
    .busy_q            (busy_q),
    .tail_q            (tail_q),
    .done_q            (done_q),
    .step_cycle_q      (step_cycle_q),
    .rot_capture       (rot_capture),
    .diag_rot_valid    (diag_rot_valid),
    .eig_jac_step_done (eig_jac_step_done)
);
