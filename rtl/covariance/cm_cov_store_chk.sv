// Assertions for cm_cov_store, bound into every instance.
module cm_cov_store_chk
  import cm_pkg::*;
#(
    parameter int unsigned WORDS = 130
) (
    input logic        clk,
    input logic        rst_n,
    input logic        drain_issue,
    input logic [10:0] drain_issue_tag,
    input logic        drain_valid_s3,
    input logic [10:0] drain_tag_s3,
    input logic        pass_issue,
    input logic        pass_bank,
    input logic [ 7:0] pass_word,
    input logic        avg_write_valid,
    input logic [ 7:0] avg_write_word,
    input logic        nrm_cov_rd_valid,
    input logic        queue_valid        [2],
    input logic [10:0] queue_tag          [2],
    input logic        mac_cov_drain_valid,
    input logic        cov_mac_drain_ready,
    input logic        seq_cov_avg_start,
    input logic        seq_cov_occ_take,
    input logic        cov_seq_occ_valid,
    input logic        cov_seq_avg_done,
    input logic [ 1:0] bank_busy,               // taken by the sequencer
    input logic [ 1:0] bank_accumulating,       // open, or closed and not yet taken
    input logic        no_bank_alarm
);

  // Parity of the drain words at issue and write-back, taken from the tags
  logic [7:0] drain_issue_word;
  logic [7:0] drain_write_word;
  logic       drain_issue_bank;
  logic       drain_write_bank;

  assign drain_issue_word = drain_issue_tag[7:0];
  assign drain_write_word = drain_tag_s3[7:0];
  assign drain_issue_bank = drain_issue_tag[10];
  assign drain_write_bank = drain_tag_s3[10];

  // WORD RANGE
  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> !$isunknown(drain_issue_tag));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s3 |-> !$isunknown(drain_tag_s3));

  a_drain_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> 32'(drain_issue_word) < WORDS);

  a_drain_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s3 |-> 32'(drain_write_word) < WORDS);

  a_pass_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue |-> 32'(pass_word) < WORDS);

  a_pass_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) avg_write_valid |-> 32'(avg_write_word) < WORDS);

  // ONE ACCESS PER RAM AND CYCLE
  a_drain_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_issue && drain_valid_s3 && drain_issue_bank == drain_write_bank
      |-> drain_issue_word[0] != drain_write_word[0]);

  a_pass_other_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue && drain_issue |-> pass_bank != drain_issue_bank);

  // The queue head keeps its RAM address even when a kill stops its read
  a_pass_other_bank_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue && queue_valid[0] |-> pass_bank != queue_tag[0][10]);

  a_pass_other_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue && drain_valid_s3 |-> pass_bank != drain_write_bank);

  a_avg_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_issue && avg_write_valid |-> pass_word[0] != avg_write_word[0]);

  a_normalizer_alone :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_cov_rd_valid |-> !pass_issue && !avg_write_valid);

  // BANK LIFETIME
  // A pass reads only a bank that the sequencer holds, so no new occasion can take it and clear its written
  // flags under the pass. Drain reads and write-backs go only to the bank of an occasion still accumulating.
  a_pass_bank_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pass_issue |-> bank_busy[pass_bank]);

  a_drain_read_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> bank_accumulating[drain_issue_bank]);

  a_drain_write_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid_s3 |-> bank_accumulating[drain_write_bank]);

  a_skip_only_without_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) no_bank_alarm |-> $past(
      (bank_busy | bank_accumulating) == 2'b11
  ));

  // QUEUE AND HANDSHAKES
  a_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid[1] |-> queue_valid[0]);

  a_drain_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cov_mac_drain_ready));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cov_occ_take |-> cov_seq_occ_valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cov_avg_start |-> !pass_issue);

  a_done_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) cov_seq_avg_done |-> !pass_issue);

  c_drain_stall :
  cover property (@(posedge clk) disable iff (!rst_n) mac_cov_drain_valid && !cov_mac_drain_ready);

endmodule

bind cm_cov_store cm_cov_store_chk #(
    .WORDS(WORDS)
) u_cm_cov_store_chk (
    .*,
    .bank_busy({bank_state[1] == BANK_BUSY, bank_state[0] == BANK_BUSY}),
    .bank_accumulating({
      bank_state[1] == BANK_OPEN || bank_state[1] == BANK_CLOSED,
      bank_state[0] == BANK_OPEN || bank_state[0] == BANK_CLOSED
    }),
    .no_bank_alarm(cov_ctl_alarm.no_bank)
);
