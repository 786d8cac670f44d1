// Assertions for cm_job_seq, bound into every instance.
module cm_job_seq_chk
  import cm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_sel_start,
    input logic                   seq_sel_write,
    input logic [  SUBBAND_W-1:0] seq_sel_subband,
    input logic [SUBBAND_MAX-1:0] ws_seq_bank_free,
    input logic                   seq_ws_set_valid,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_keep,
    input logic                   sel_seq_done,
    input logic                   seq_cov_avg_start,
    input logic                   seq_ws_job_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BANK OWNERSHIP
  logic [SUBBAND_MAX-1:0] bank_free_s1;

  always_ff @(posedge clk) bank_free_s1 <= ws_seq_bank_free;

  a_write_only_free_bank :
  assert property (seq_sel_start && seq_sel_write |-> bank_free_s1[seq_sel_subband]);

  // SET RECORD
  a_set_after_job :
  assert property (seq_ws_set_valid |-> $past(sel_seq_done));

  a_set_mask :
  assert property (seq_ws_set_valid |-> seq_ws_set_mask[0] && (seq_ws_set_keep & ~seq_ws_set_mask) == '0);

  a_job_announced :
  assert property (seq_cov_avg_start == seq_ws_job_valid);

endmodule

bind cm_job_seq cm_job_seq_chk u_cm_job_seq_chk (.*);
