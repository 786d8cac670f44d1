// Top-level assertions on the path from the register file's RESTART to the sequencer's restart pulse.
module cm_top_chk
  import cm_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          ctl_all_enable,
    input cm_epoch_cfg_t ctl_tim_epoch_cfg,
    input logic          tim_ctl_commit_done,
    input logic          tim_ws_epoch_commit,
    input logic          tim_seq_restart
);

  // RESTART PATH
  // The register file's own checker ties the offered RESTART to the APB port. Here every completed
  // commit, taken at a boundary or completed while disabled, carries the bit offered in the cycle
  // before its done pulse.
  a_restart_pulse_given :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ctl_commit_done && $past(ctl_tim_epoch_cfg.restart) |-> tim_seq_restart)
  else $error("commit of a RESTART written before it gave no restart pulse");

  a_restart_pulse_caused :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_seq_restart |-> tim_ctl_commit_done && $past(ctl_tim_epoch_cfg.restart))
  else $error("restart pulse without a committed RESTART");

  c_restart_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) tim_seq_restart && tim_ws_epoch_commit);

  c_restart_pulse_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) tim_seq_restart && !$past(ctl_all_enable));

endmodule

bind cm_top cm_top_chk u_cm_top_chk (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .ctl_all_enable     (ctl_all_enable),
    .ctl_tim_epoch_cfg  (ctl_tim_epoch_cfg),
    .tim_ctl_commit_done(tim_ctl_commit_done),
    .tim_ws_epoch_commit(tim_ws_epoch_commit),
    .tim_seq_restart    (tim_seq_restart)
);
