// Reset check of the synthesized UL16 netlist: every control output is known in and after reset.

module tb_gate_reset;
  import cm_pkg::*;

  localparam int unsigned N_ANT = 16;
  localparam int unsigned N_BEAM = 4;
  localparam int unsigned N_PORT = N_ANT / PORT_ANT;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned CHECK_FROM_CYCLE = 4;  // reset synchronizer assertion settles
  localparam int unsigned RUN_CYCLES = 200;
  localparam int unsigned APB_WAIT_MAX = 8;
  localparam logic [31:0] ID_VALUE = 32'h434D_0102;
  localparam logic [31:0] BUILD_VALUE = {15'd0, 1'b0, 3'd0, 5'(N_BEAM), 8'(N_ANT)};

  logic clk;
  logic rst_n;
  logic frame_pulse;

  logic [N_PORT-1:0] s_ul_tvalid;
  logic [N_PORT-1:0] s_ul_tready;
  logic [N_PORT-1:0][BEAT_W-1:0] s_ul_tdata;
  logic [N_PORT-1:0][TAG_W-1:0] s_ul_tuser;
  logic [N_PORT-1:0] s_ul_tlast;

  logic m_beam_tvalid;
  logic m_beam_tready;
  logic [N_BEAM*CPX_W-1:0] m_beam_tdata;
  logic [TAG_W-1:0] m_beam_tuser;
  logic m_beam_tlast;

  logic s_dl_tvalid;
  logic s_dl_tready;
  logic [N_BEAM*CPX_W-1:0] s_dl_tdata;
  logic [TAG_W-1:0] s_dl_tuser;
  logic s_dl_tlast;
  logic [N_PORT-1:0] m_dl_tvalid;
  logic [N_PORT-1:0] m_dl_tready;
  logic [N_PORT-1:0][BEAT_W-1:0] m_dl_tdata;
  logic [N_PORT-1:0][TAG_W-1:0] m_dl_tuser;
  logic [N_PORT-1:0] m_dl_tlast;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  logic irq;

  int unsigned check_count;
  int unsigned error_count;

  // DESIGN
  cm_top u_dut (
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

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CONTROL OUTPUT CHECK
  // Sideband outputs (tlast, tuser, burst fields) are checked only while their valid is high.
  task automatic check_known(input string phase, input int unsigned cycle);
    logic [9:0] known_flags;
    string names[10];
    names = '{
        "s_ul_tready",
        "m_beam_tvalid",
        "s_dl_tready",
        "m_dl_tvalid",
        "apb_pready",
        "apb_pslverr",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready",
        "irq"
    };
    known_flags = {
      !$isunknown(irq),
      !$isunknown(m_axi_bready),
      !$isunknown(m_axi_wvalid),
      !$isunknown(m_axi_awvalid),
      !$isunknown(apb_pslverr),
      !$isunknown(apb_pready),
      !$isunknown(m_dl_tvalid),
      !$isunknown(s_dl_tready),
      !$isunknown(m_beam_tvalid),
      !$isunknown(s_ul_tready)
    };
    for (int index = 0; index < 10; index++) begin
      check_count++;
      if (!known_flags[index])
        report_error($sformatf("%s cycle %0d: %s is unknown", phase, cycle, names[index]));
    end

    if (m_beam_tvalid === 1'b1) begin
      check_count++;
      if ($isunknown({m_beam_tlast, m_beam_tuser})) report_error("beam sideband unknown");
    end
    if (m_axi_awvalid === 1'b1) begin
      check_count++;
      if ($isunknown({m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})) begin
        report_error("write address unknown");
      end
    end
    if (m_axi_wvalid === 1'b1) begin
      check_count++;
      if ($isunknown({m_axi_wlast, m_axi_wstrb})) report_error("write sideband unknown");
    end
  endtask

  task automatic report_error(input string message);
    error_count++;
    if (error_count <= 20) $display("ERROR %s", message);
  endtask

  // APB READ
  // The access phase is held until apb_pready, within a bound from the reset release.
  task automatic apb_read(input logic [11:0] address, input logic [31:0] expected,
                          input string name);
    int unsigned wait_cycles;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = address;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;  // let the read data settle after the access phase starts
    wait_cycles = 0;
    while (apb_pready !== 1'b1 && wait_cycles < APB_WAIT_MAX) begin
      check_known("apb access", wait_cycles);
      @(negedge clk);
      #1;
      wait_cycles++;
    end
    check_count++;
    if (apb_pready !== 1'b1) begin
      report_error($sformatf("%s read: no apb_pready after %0d cycles", name, wait_cycles));
    end else if (apb_prdata !== expected || apb_pslverr !== 1'b0) begin
      report_error($sformatf(
                   "%s read: data %h slverr %b, expected %h slverr 0",
                   name,
                   apb_prdata,
                   apb_pslverr,
                   expected
                   ));
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // STIMULUS
  initial begin
    check_count = 0;
    error_count = 0;

    rst_n = 1'b0;
    frame_pulse = 1'b0;
    s_ul_tvalid = '0;
    s_ul_tdata = '0;
    s_ul_tuser = '0;
    s_ul_tlast = '0;
    m_beam_tready = 1'b1;
    s_dl_tvalid = 1'b0;
    s_dl_tdata = '0;
    s_dl_tuser = '0;
    s_dl_tlast = 1'b0;
    m_dl_tready = '1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;

    // Outputs are sampled just before each rising edge
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= CHECK_FROM_CYCLE) check_known("in reset", cycle);
    end
    // The read setup phase starts in the first cycle after the reset release.
    rst_n = 1'b1;
    apb_read(12'h000, ID_VALUE, "ID");
    apb_read(12'h004, BUILD_VALUE, "BUILD");
    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED gate_reset checks=%0d", check_count);
    end else begin
      $display("TEST FAILED gate_reset errors=%0d", error_count);
      $error("gate-level reset test failed");
    end
    $finish;
  end

endmodule
