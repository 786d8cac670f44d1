// Assertions for cm_subspace_sel, bound into every instance.
module cm_subspace_sel_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT  = 64,
    parameter int unsigned N_BEAM = 16,
    parameter int unsigned KEY_W  = 38
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       ctl_all_soft_reset,
    input logic                                       sel_ws_wr_valid,
    input logic              [      3:0]              sel_ws_wr_beam,
    input logic                                       sel_seq_done,
    input logic                                       sel_ctl_rpt_valid,
    input logic                                       ctl_sel_rpt_ready,
    input cm_report_header_t                          sel_ctl_rpt_header,
    input logic              [N_ANT-1:0][JAC_A_W-1:0] sel_ctl_rpt_eigen,
    input logic                                       sel_ctl_quiet,
    input logic                                       run_start,
    input logic                                       sorted_ready,
    input logic              [N_ANT-1:0][  KEY_W-1:0] sorted_key,
    input logic                                       running,
    input logic                                       seq_sel_start
);

  // WRITES AND REPORT
  a_beam_range :
  assert property (@(posedge clk) disable iff (!rst_n) sel_ws_wr_valid |-> 32'(sel_ws_wr_beam) < N_BEAM);

  a_report_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) sel_seq_done |-> sel_ctl_rpt_valid);

  a_report_rises_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sel_ctl_rpt_valid) |-> sel_seq_done);

  // REPORT HANDSHAKE
  a_report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_ctl_rpt_valid && !ctl_sel_rpt_ready |=> sel_ctl_rpt_valid && $stable(
      sel_ctl_rpt_header
  ) && $stable(
      sel_ctl_rpt_eigen
  ));

  a_report_released :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sel_rpt_ready |=> !sel_ctl_rpt_valid);

  a_ready_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sel_rpt_ready |-> sel_ctl_rpt_valid);

  a_run_waits_for_report :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> !sel_ctl_rpt_valid);

  a_no_write_under_record :
  assert property (@(posedge clk) disable iff (!rst_n) sel_ws_wr_valid |-> !sel_ctl_rpt_valid);

  a_quiet_without_record :
  assert property (@(posedge clk) disable iff (!rst_n) sel_ctl_quiet |-> !sel_ctl_rpt_valid);

  a_quiet_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |=> !sel_ws_wr_valid);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sel_start |-> !running);

  // SORTED ORDER
  for (genvar k = 0; k + 1 < N_ANT; k++) begin : g_order
    a_descending :
    assert property (@(posedge clk) disable iff (!rst_n) sorted_ready |-> sorted_key[k] > sorted_key[k+1]);
  end

endmodule

bind cm_subspace_sel cm_subspace_sel_chk #(
    .N_ANT (N_ANT),
    .N_BEAM(N_BEAM),
    .KEY_W (KEY_W)
) u_cm_subspace_sel_chk (.*);
