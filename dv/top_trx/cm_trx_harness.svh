// Clock, interfaces and the TRX cm_top instance shared by the TRX testbenches.
`ifndef CM_N_ANT
  `define CM_N_ANT 64
`endif
  localparam int unsigned N_ANT = `CM_N_ANT;
  localparam int unsigned N_BEAM = N_ANT / 4;
  localparam int unsigned N_PORT = N_ANT / PORT_ANT;
  localparam real CLK_HALF_NS = 1.3565;

  // ---------------------------------------------------------------------------
  // CLOCK AND INTERFACES
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #(CLK_HALF_NS * 1ns) clk = ~clk;

  cm_sys_if sys (.clk(clk));
  cm_ul_if ul (.clk(clk));
  cm_beam_if beam (.clk(clk));
  cm_apb_if apb (.clk(clk));
  cm_axi_wr_if axi (.clk(clk));
  cm_dl_in_if dl_in (.clk(clk));
  cm_dl_out_if dl_out (.clk(clk));

  logic [N_BEAM*CPX_W-1:0] beam_tdata;
  assign beam.tdata = BEAT_W'(beam_tdata);

  // Ports past N_PORT stay idle in a reduced build
  logic [N_PORT-1:0] ul_tready;
  logic [N_PORT-1:0] dl_tvalid;
  logic [N_PORT-1:0][BEAT_W-1:0] dl_tdata;
  logic [N_PORT-1:0][TAG_W-1:0] dl_tuser;
  logic [N_PORT-1:0] dl_tlast;
  always_comb begin
    ul.tready = '0;
    ul.tready[N_PORT-1:0] = ul_tready;
    dl_out.tvalid = '0;
    dl_out.tvalid[N_PORT-1:0] = dl_tvalid;
    dl_out.tdata = '0;
    dl_out.tdata[N_PORT-1:0] = dl_tdata;
    dl_out.tuser = '0;
    dl_out.tuser[N_PORT-1:0] = dl_tuser;
    dl_out.tlast = '0;
    dl_out.tlast[N_PORT-1:0] = dl_tlast;
  end

  // ---------------------------------------------------------------------------
  // BLOCK UNDER TEST
  // ---------------------------------------------------------------------------
  cm_top #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(1'b1)
  ) dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .frame_pulse  (sys.frame_pulse),
      .s_ul_tvalid  (ul.tvalid[N_PORT-1:0]),
      .s_ul_tready  (ul_tready),
      .s_ul_tdata   (ul.tdata[N_PORT-1:0]),
      .s_ul_tuser   (ul.tuser[N_PORT-1:0]),
      .s_ul_tlast   (ul.tlast[N_PORT-1:0]),
      .m_beam_tvalid(beam.tvalid),
      .m_beam_tready(beam.tready),
      .m_beam_tdata (beam_tdata),
      .m_beam_tuser (beam.tuser),
      .m_beam_tlast (beam.tlast),
      .s_dl_tvalid  (dl_in.tvalid),
      .s_dl_tready  (dl_in.tready),
      .s_dl_tdata   (dl_in.tdata[N_BEAM*CPX_W-1:0]),
      .s_dl_tuser   (dl_in.tuser),
      .s_dl_tlast   (dl_in.tlast),
      .m_dl_tvalid  (dl_tvalid),
      .m_dl_tready  (dl_out.tready[N_PORT-1:0]),
      .m_dl_tdata   (dl_tdata),
      .m_dl_tuser   (dl_tuser),
      .m_dl_tlast   (dl_tlast),
      .apb_psel     (apb.psel),
      .apb_penable  (apb.penable),
      .apb_pwrite   (apb.pwrite),
      .apb_paddr    (apb.paddr),
      .apb_pwdata   (apb.pwdata),
      .apb_pstrb    (apb.pstrb),
      .apb_pprot    (apb.pprot),
      .apb_pready   (apb.pready),
      .apb_prdata   (apb.prdata),
      .apb_pslverr  (apb.pslverr),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .irq          (sys.irq)
  );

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
