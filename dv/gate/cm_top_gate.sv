// Synthesized cm_top netlist under the parameters of the RTL, for the top-level testbenches.
module cm_top
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 16,
    parameter int unsigned N_BEAM = 4,
    parameter bit TRX_EN = 1'b0,
    localparam int unsigned N_PORT = N_ANT / PORT_ANT
) (
    input logic clk,
    input logic rst_n,
    input logic frame_pulse,

    // UL RESOURCE ELEMENTS
    input  logic [N_PORT-1:0]             s_ul_tvalid,
    output logic [N_PORT-1:0]             s_ul_tready,
    input  logic [N_PORT-1:0][BEAT_W-1:0] s_ul_tdata,
    input  logic [N_PORT-1:0][ TAG_W-1:0] s_ul_tuser,
    input  logic [N_PORT-1:0]             s_ul_tlast,

    // BEAMS
    output logic                    m_beam_tvalid,
    input  logic                    m_beam_tready,
    output logic [N_BEAM*CPX_W-1:0] m_beam_tdata,
    output logic [       TAG_W-1:0] m_beam_tuser,
    output logic                    m_beam_tlast,

    // DL LAYERS AND ANTENNAS
    input  logic                                s_dl_tvalid,
    output logic                                s_dl_tready,
    input  logic [N_BEAM*CPX_W-1:0]             s_dl_tdata,
    input  logic [       TAG_W-1:0]             s_dl_tuser,
    input  logic                                s_dl_tlast,
    output logic [      N_PORT-1:0]             m_dl_tvalid,
    input  logic [      N_PORT-1:0]             m_dl_tready,
    output logic [      N_PORT-1:0][BEAT_W-1:0] m_dl_tdata,
    output logic [      N_PORT-1:0][ TAG_W-1:0] m_dl_tuser,
    output logic [      N_PORT-1:0]             m_dl_tlast,

    // APB4
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // AXI4 REPORT WRITES
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [ 3:0] m_axi_awid,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    input  logic [ 3:0] m_axi_bid,
    input  logic [ 1:0] m_axi_bresp,

    output logic irq
);

  // The netlist is built for UL16 only.
  initial begin
    if (N_ANT != 16 || N_BEAM != 4 || TRX_EN != 1'b0)
      $fatal(1, "netlist built for N_ANT=16 N_BEAM=4 TRX_EN=0");
  end

  cm_top_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_pulse  (frame_pulse),
      .s_ul_tvalid  (s_ul_tvalid),
      .s_ul_tready  (s_ul_tready),
      .s_ul_tdata   (s_ul_tdata),
      .s_ul_tuser   (s_ul_tuser),
      .s_ul_tlast   (s_ul_tlast),
      .m_beam_tvalid(m_beam_tvalid),
      .m_beam_tready(m_beam_tready),
      .m_beam_tdata (m_beam_tdata),
      .m_beam_tuser (m_beam_tuser),
      .m_beam_tlast (m_beam_tlast),
      .s_dl_tvalid  (s_dl_tvalid),
      .s_dl_tready  (s_dl_tready),
      .s_dl_tdata   (s_dl_tdata),
      .s_dl_tuser   (s_dl_tuser),
      .s_dl_tlast   (s_dl_tlast),
      .m_dl_tvalid  (m_dl_tvalid),
      .m_dl_tready  (m_dl_tready),
      .m_dl_tdata   (m_dl_tdata),
      .m_dl_tuser   (m_dl_tuser),
      .m_dl_tlast   (m_dl_tlast),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_pready   (apb_pready),
      .apb_prdata   (apb_prdata),
      .apb_pslverr  (apb_pslverr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .irq          (irq)
  );

endmodule
