// Bound assertions for the eigenvector array step sequencer.
module cm_eigvec_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned XCHG_COUNT = 36
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     jac_eig_start,
    input logic                                                     jac_eig_warm,
    input logic                                                     jac_eig_rot_valid,
    input logic                                                     active_q,
    input logic        [COUNT_W-1:0]                                count_q,
    input logic                                                     step_done_q,
    input logic                                                     trk_eig_load_valid,
    input logic                                                     load_valid_q,
    input cm_jac_cpx_t [N_ANT/8-1:0][N_ANT/8-1:0][JAC_BLOCK**2-1:0] proc_entry
);

  localparam int unsigned P = N_ANT / JAC_BLOCK;
  // Longer than any gap between the start and the steps of one job (37 cycles), and
  // shorter than the select and write-back that separate two jobs.
  localparam int unsigned JOB_GAP = 64;
  localparam int unsigned GAP_W = $clog2(JOB_GAP + 1);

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

  // ROW LOAD OUTSIDE A JOB
  logic [GAP_W-1:0] since_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_step <= GAP_W'(JOB_GAP);
    else if (jac_eig_start || jac_eig_rot_valid || step_done_q) since_step <= '0;
    else if (since_step != GAP_W'(JOB_GAP)) since_step <= since_step + GAP_W'(1);
  end

  load_outside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_eig_load_valid || load_valid_q |-> !active_q && !jac_eig_start
          && !jac_eig_rot_valid && since_step == GAP_W'(JOB_GAP))
  else $error("row load while a job runs");

  // WARM START KEEPS V
  cm_jac_cpx_t [P-1:0][P-1:0][JAC_BLOCK**2-1:0] entry_before_start;
  logic                                         warm_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_start_q <= 1'b0;
    else warm_start_q <= jac_eig_start && jac_eig_warm;
  end

  always_ff @(posedge clk) begin
    if (jac_eig_start && jac_eig_warm) entry_before_start <= proc_entry;
  end

  warm_start_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_start_q |-> proc_entry == entry_before_start)
  else $error("warm start changed the eigenvector entries");

endmodule

bind cm_eigvec_array cm_eigvec_chk #(
    .N_ANT     (N_ANT),
    .COUNT_W   (COUNT_W),
    .XCHG_COUNT(XCHG_COUNT)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .jac_eig_start     (jac_eig_start),
    .jac_eig_warm      (jac_eig_warm),
    .jac_eig_rot_valid (jac_eig_rot_valid),
    .trk_eig_load_valid(trk_eig_load_valid),
    .load_valid_q      (load_valid_q),
    .proc_entry        (proc_entry),
    .active_q          (active_q),
    .count_q           (count_q),
    .step_done_q       (step_done_q)
);
