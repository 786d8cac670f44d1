// Assertions for cm_normalizer, bound into every instance.
module cm_normalizer_chk
  import cm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              seq_nrm_start,
    input logic              issuing,
    input logic              nrm_cov_rd_valid,
    input logic        [7:0] nrm_cov_rd_word,
    input logic              nrm_jac_load_valid,
    input logic              nrm_jac_start,
    input logic              nrm_seq_done,
    input logic signed [6:0] nrm_seq_shift
);

  // SEQUENCE
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_nrm_start |-> !issuing);

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_cov_rd_valid |-> !$isunknown(nrm_cov_rd_word));

  a_start_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_jac_start |-> $past(nrm_jac_load_valid));

  a_done_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_jac_start == nrm_seq_done);

  a_beats_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_jac_load_valid && !$past(
      nrm_jac_load_valid
  ) |=> nrm_jac_load_valid);

  // EXPONENT RANGE (trace below 2^54)
  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_seq_done |-> nrm_seq_shift >= -24);

endmodule

bind cm_normalizer cm_normalizer_chk u_cm_normalizer_chk (.*);
