// Sounding-to-weights tests on the TRX64 build, with the DL ports idle.
module tb_sound_trx;
  import cm_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_sound_test_pkg::*;

  `include "cm_trx_harness.svh"

  // The averaging starts place the reset stimulus only, as in the uplink
  // sounding testbench
  always @(posedge clk) begin
    if (sys.rst_n === 1'b1 && dut.seq_cov_avg_start === 1'b1) observed_avg_start.push_back(sys.cycle);
  end

  // ---------------------------------------------------------------------------
  // JOB PROBES
  // ---------------------------------------------------------------------------
  // Internal job boundaries for the cycle test and the write-back reset. No
  // port shows them, and they are measured or used to place stimulus only.
  always @(posedge clk) begin
    if (sys.rst_n === 1'b1) begin
      if (dut.seq_cov_avg_start === 1'b1) probe_avg_start.push_back(sys.cycle);
      if (dut.sel_ws_wr_valid === 1'b1) probe_weight_write.push_back(sys.cycle);
      if (dut.seq_trk_wb_start === 1'b1) probe_wback_start.push_back(sys.cycle);
      if (dut.trk_seq_wb_done === 1'b1) probe_wback_done.push_back(sys.cycle);
    end
  end

  a_dl_idle :
  assert property (@(posedge clk) disable iff (!sys.rst_n) dl_out.tvalid == '0);

  initial begin
    cm_sound_test test;
    sys.rst_n = 1'b0;
    sys.frame_pulse = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    ul.tvalid = '0;
    beam.tready = 1'b1;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    dl_in.tvalid = 1'b0;
    dl_in.tdata = '0;
    dl_in.tuser = '0;
    dl_in.tlast = 1'b0;
    dl_out.tready = '1;
    test = new(sys, ul, beam, apb, axi, N_ANT);
    test.env.trx_build = 1'b1;
    test.run();
    $finish;
  end
endmodule
