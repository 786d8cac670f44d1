// Top-level testbench of cm_top.
module tb;
  import cm_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_ul_test_pkg::*;

`ifndef CM_N_ANT
  `define CM_N_ANT 64
`endif
  localparam int unsigned N_ANT = `CM_N_ANT;
  `include "cm_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // PORT RULES
  // ---------------------------------------------------------------------------
  property p_hold_until_taken(logic valid, logic ready, logic [BEAT_W+TAG_W:0] payload);
    @(posedge clk) disable iff (!sys.rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_beam_hold :
  assert property (p_hold_until_taken(beam.tvalid, beam.tready, {beam.tdata, beam.tuser, beam.tlast}));

  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      {axi.awaddr, axi.awlen, axi.awid}
  ));

  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ));

  // Nothing is accepted while the block is in reset. The builds for the
  // netlist and for Verilator start the synchronizer as the random draw leaves
  // it, and an internal reset that is already low has no edge, so the flops
  // behind it are reset by the first clock edge: the checks start at the
  // second edge of a reset.
  logic reset_seen;
  always @(posedge clk or posedge sys.rst_n) begin
    if (sys.rst_n) reset_seen <= 1'b0;
    else reset_seen <= 1'b1;
  end

  a_ul_ready_in_reset :
  assert property (@(posedge clk) !sys.rst_n && reset_seen |-> ul_tready == '0);

  a_apb_ready_in_reset :
  assert property (@(posedge clk) !sys.rst_n && reset_seen |-> !apb.pready);

  a_axi_bready_in_reset :
  assert property (@(posedge clk) !sys.rst_n && reset_seen |-> !axi.bready);

  a_beam_quiet_in_reset :
  assert property (@(posedge clk) !sys.rst_n && reset_seen |-> !beam.tvalid && !axi.awvalid && !axi.wvalid);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!sys.rst_n) !$isunknown(
      {beam.tvalid, ul_tready, apb.pready, axi.awvalid, axi.wvalid, axi.bready, sys.irq}
  ));

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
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
    test = new(sys, ul, beam, apb, axi, N_ANT);

    // The reset falls before the first clock edge, so that the asynchronous
    // reset acts on the random start state at once. The synchronizer is
    // started released, because an internal reset that starts low has no edge
    // and would leave the random state in place up to the first clock edge.
    // The netlist has no synchronizer of that name, so it starts as the draw
    // leaves it.
`ifdef CM_TB_NETLIST
    #(CLK_HALF_NS * 0.5ns);
`else
    force dut.u_reset_sync.stage = 2'b11;
    #(CLK_HALF_NS * 0.25ns);
    release dut.u_reset_sync.stage;
    #(CLK_HALF_NS * 0.25ns);
`endif
    sys.rst_n = 1'b0;
    test.run();
    $finish;
  end
endmodule
