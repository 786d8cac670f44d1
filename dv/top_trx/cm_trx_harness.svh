// The shared top-level harness on the TRX build, and the port rules of the TRX testbenches.
`ifndef CM_N_ANT
  `define CM_N_ANT 64
`endif
  localparam int unsigned N_ANT = `CM_N_ANT;
`define CM_TB_TRX
  `include "cm_tb_harness.svh"
`undef CM_TB_TRX

  // ---------------------------------------------------------------------------
  // PORT RULES
  // ---------------------------------------------------------------------------
  // Nothing is accepted while the block is in reset, nor in the first cycle
  // after the release, and every output is quiet during reset
  logic reset_seen;
  logic released_last;
  always @(posedge clk or posedge sys.rst_n) begin
    if (sys.rst_n) reset_seen <= 1'b0;
    else reset_seen <= 1'b1;
  end
  always @(posedge clk) released_last <= sys.rst_n !== 1'b1;

  a_beam_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) beam.tvalid && !beam.tready |=> beam.tvalid && $stable(
      {beam.tdata, beam.tuser, beam.tlast}
  ));

  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      {axi.awaddr, axi.awlen, axi.awid}
  ));

  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ));

  a_ready_in_reset :
  assert property (@(posedge clk) !sys.rst_n && reset_seen |-> ul.tready == '0 && !dl_in.tready && !apb.pready);

  a_dl_ready_after_release :
  assert property (@(posedge clk) sys.rst_n && released_last |-> !dl_in.tready);

  a_quiet_in_reset :
  assert property (@(posedge clk) !sys.rst_n && reset_seen |-> !beam.tvalid && !axi.awvalid && !axi.wvalid &&
                   dl_out.tvalid == '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!sys.rst_n) !$isunknown(
      {beam.tvalid, ul.tready, dl_in.tready, dl_out.tvalid, apb.pready, axi.awvalid, axi.wvalid, axi.bready, sys.irq}
  ));
