// Bound assertions for the eigenvector array step sequencer.
module cm_eigvec_chk #(
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned XCHG_COUNT = 36
) (
    input logic               clk,
    input logic               rst_n,
    input logic               jac_eig_start,
    input logic               jac_eig_rot_valid,
    input logic               active_q,
    input logic [COUNT_W-1:0] count_q,
    input logic               step_done_q
);

  // A step must finish before the next rotations arrive, because the
  // rotation latch and the entries are shared by consecutive steps.
  rotations_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jac_eig_rot_valid |-> !active_q)
  else $error("rotations arrived while the previous step was still running");

  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) jac_eig_start |-> !active_q)
  else $error("identity load while a step was running");

  count_range :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> count_q <= COUNT_W'(XCHG_COUNT))
  else $error("step counter out of range");

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) step_done_q |=> !step_done_q)
  else $error("step done longer than one cycle");

endmodule

bind cm_eigvec_array cm_eigvec_chk #(
    .COUNT_W   (COUNT_W),
    .XCHG_COUNT(XCHG_COUNT)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .jac_eig_start    (jac_eig_start),
    .jac_eig_rot_valid(jac_eig_rot_valid),
    .active_q         (active_q),
    .count_q          (count_q),
    .step_done_q      (step_done_q)
);
