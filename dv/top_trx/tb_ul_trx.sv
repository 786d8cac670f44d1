// Uplink top-level tests on the TRX64 build, with the DL ports idle.
module tb_ul_trx;
  import cm_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_ul_test_pkg::*;

  `include "cm_trx_harness.svh"

  a_dl_idle :
  assert property (@(posedge clk) disable iff (!sys.rst_n) dl_out.tvalid == '0);

  initial begin
    cm_tb_test test;
    sys.rst_n = 1'b1;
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

    // The reset falls before the first clock edge, so that the asynchronous
    // reset acts on the random start state at once. The synchronizer is
    // started released, because an internal reset that starts low has no edge
    // and would leave the random state in place up to the first clock edge.
    force dut.u_reset_sync.stage = 2'b11;
    #(CLK_HALF_NS * 0.25ns);
    release dut.u_reset_sync.stage;
    #(CLK_HALF_NS * 0.25ns);
    sys.rst_n = 1'b0;
    test.run();
    $finish;
  end
endmodule
