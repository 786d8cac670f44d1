// Clock, interfaces and the cm_top instance shared by the top-level testbenches.
`ifdef CM_TB_TRX
  localparam bit TRX_EN = 1'b1;
`else
  localparam bit TRX_EN = 1'b0;
`endif
  localparam int unsigned N_BEAM = N_ANT / 4;
  localparam int unsigned N_PORT = N_ANT / 16;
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
`ifdef CM_TB_TRX
  cm_dl_in_if dl_in (.clk(clk));
  cm_dl_out_if dl_out (.clk(clk));

  // DL ports past N_PORT stay idle in a reduced build
  logic [N_PORT-1:0] dl_tvalid;
  logic [N_PORT-1:0][BEAT_W-1:0] dl_tdata;
  logic [N_PORT-1:0][TAG_W-1:0] dl_tuser;
  logic [N_PORT-1:0] dl_tlast;
  always_comb begin
    dl_out.tvalid = '0;
    dl_out.tvalid[N_PORT-1:0] = dl_tvalid;
    dl_out.tdata = '0;
    dl_out.tdata[N_PORT-1:0] = dl_tdata;
    dl_out.tuser = '0;
    dl_out.tuser[N_PORT-1:0] = dl_tuser;
    dl_out.tlast = '0;
    dl_out.tlast[N_PORT-1:0] = dl_tlast;
  end
`endif

  logic [N_BEAM*CPX_W-1:0] beam_tdata;
  logic [N_PORT-1:0] ul_tready;
  assign beam.tdata = BEAT_W'(beam_tdata);
  always_comb begin
    ul.tready = '0;
    ul.tready[N_PORT-1:0] = ul_tready;
  end

  // ---------------------------------------------------------------------------
  // BLOCK UNDER TEST
  // ---------------------------------------------------------------------------
  cm_top #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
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
`ifdef CM_TB_TRX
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
`else
      .s_dl_tvalid  (1'b0),
      .s_dl_tready  (),
      .s_dl_tdata   ('0),
      .s_dl_tuser   ('0),
      .s_dl_tlast   (1'b0),
      .m_dl_tvalid  (),
      .m_dl_tready  ('1),
      .m_dl_tdata   (),
      .m_dl_tuser   (),
      .m_dl_tlast   (),
`endif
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
