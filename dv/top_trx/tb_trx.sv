// Top-level testbench of the TRX64 downlink path.
module tb_trx;
  import cm_pkg::*;
  import cm_tb_pkg::*;
  import cm_trx_test_pkg::*;

  `include "cm_trx_harness.svh"

  initial begin
    cm_trx_test test;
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
    dl_out.tready = '1;
    test = new(sys, ul, beam, apb, axi, dl_in, dl_out, N_ANT);
    #(CLK_HALF_NS * 0.5ns);
    sys.rst_n = 1'b0;
    test.run();
    $finish;
  end
endmodule
