// Assertions for cm_report_axi, bound into every instance.
module cm_report_axi_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [63:0] m_axi_wdata,
    input logic        m_axi_wlast,
    input logic        m_axi_bready,
    input logic        sel_ctl_rpt_valid,
    input logic        ctl_sel_rpt_ready,
    input logic        ctl_all_soft_reset,
    input logic        ctl_rpt_ring_clear,
    input logic        issue,
    input logic [ 1:0] outstanding,
    input logic        rpt_ctl_quiet
);

  // AXI4 CHANNELS
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd8) <= 13'd4096);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 2'd2);

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_bready);

  // RECORD HANDSHAKE AND SOFT RESET
  a_ready_only_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sel_rpt_ready |-> sel_ctl_rpt_valid);

  a_ready_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sel_rpt_ready |=> !ctl_sel_rpt_ready);

  a_burst_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid || m_axi_wvalid |-> sel_ctl_rpt_valid);

  a_soft_reset_starts_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_soft_reset && !m_axi_awvalid |=> !$rose(
      m_axi_awvalid
  ));

  // RING
  a_no_issue_on_ring_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rpt_ring_clear |-> !issue);

  a_ring_cleared_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_rpt_ring_clear |-> (outstanding == '0) && !m_axi_awvalid && !m_axi_wvalid);

  a_quiet_means_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    rpt_ctl_quiet |-> (outstanding == '0) && !m_axi_awvalid && !m_axi_wvalid);

endmodule

bind cm_report_axi cm_report_axi_chk u_cm_report_axi_chk (.*);
