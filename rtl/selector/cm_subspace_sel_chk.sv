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
    input logic                                       seq_sel_start,

    // capture test
    input logic                                         seq_sel_warm,
    input logic                                         seq_sel_no_energy,
    input logic        [              4:0]              seq_sel_n_beam,
    input logic        [  TRK_COUNT_W-1:0]              seq_sel_count,
    input logic        [TRK_CAPTURE_W-1:0]              seq_sel_capture_thr,
    input logic signed [ TRK_ENERGY_W-1:0]              trk_sel_energy,
    input logic                                         jac_sel_done,
    input logic        [        N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag,
    input logic                                         sel_seq_loss,
    input logic        [        N_ANT-1:0]              sel_seq_mask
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

  // CAPTURE TEST
  // The job's diagonal is ranked by repeated selection of the largest value, the lower position first among
  // equal ones. E_best, the mask and the compare are formed again in 64-bit integers.
  longint                  diag_value      [N_ANT];
  logic                    job_warm;
  logic                    job_no_energy;
  int unsigned             job_beams;
  int unsigned             job_count;
  longint                  job_threshold;
  longint                  job_energy_prev;
  longint                  expect_best;
  logic                    expect_loss;
  logic        [N_ANT-1:0] expect_mask;

  always_ff @(posedge clk) begin
    if (jac_sel_done) begin
      for (int unsigned p = 0; p < N_ANT; p++) diag_value[p] <= longint'($signed(jac_sel_diag[p]));
    end
    if (seq_sel_start) begin
      job_warm        <= seq_sel_warm;
      job_no_energy   <= seq_sel_no_energy;
      job_beams       <= (32'(seq_sel_n_beam) < N_BEAM) ? 32'(seq_sel_n_beam) : N_BEAM;
      job_count       <= 32'(seq_sel_count);
      job_threshold   <= longint'(seq_sel_capture_thr);
      job_energy_prev <= longint'(trk_sel_energy);
    end
  end

  always_comb begin
    logic   [N_ANT-1:0] taken;
    longint             best_value;
    int                 best_position;
    taken         = '0;
    best_position = -1;
    best_value    = 0;
    expect_best   = 0;
    expect_mask = '0;
    for (int unsigned rank = 0; rank < N_ANT; rank++) begin
      if (rank < job_count || rank < job_beams) begin
        best_position = -1;
        best_value    = 0;
        for (int unsigned p = 0; p < N_ANT; p++) begin
          if (!taken[p] && (best_position < 0 || diag_value[p] > best_value)) begin
            best_position = int'(p);
            best_value    = diag_value[p];
          end
        end
        taken[best_position] = 1'b1;
        if (rank < job_count) expect_best += best_value;
        if (rank < job_beams) expect_mask[best_position] = 1'b1;
      end
    end
    expect_loss = job_warm && !job_no_energy && (job_energy_prev * 256 < expect_best * job_threshold);
  end

  // The selector ranks at most 16 values, and the sequencer never stores more than N_BEAM
  localparam int unsigned COUNT_MAX = (N_ANT < BEAM_MAX) ? N_ANT : BEAM_MAX;

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sel_start |-> 32'(seq_sel_count) <= COUNT_MAX)
  else $error("stored beam count %0d above the %0d values the selector ranks", seq_sel_count, COUNT_MAX);

  a_capture_loss :
  assert property (@(posedge clk) disable iff (!rst_n) sel_seq_done |-> sel_seq_loss == expect_loss)
  else
    $error(
        "capture test %0b, expected %0b (E_prev %0d, E_best %0d, threshold %0d)",
        $sampled(
            sel_seq_loss
        ),
        $sampled(
            expect_loss
        ),
        $sampled(
            job_energy_prev
        ),
        $sampled(
            expect_best
        ),
        $sampled(
            job_threshold
        )
    );

  a_capture_mask :
  assert property (@(posedge clk) disable iff (!rst_n) sel_seq_done |-> sel_seq_mask == expect_mask)
  else $error("capture mask %h, expected %h", $sampled(sel_seq_mask), $sampled(expect_mask));

  a_report_loss :
  assert property (@(posedge clk) disable iff (!rst_n) sel_seq_done |-> sel_ctl_rpt_header.track_loss == sel_seq_loss);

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
