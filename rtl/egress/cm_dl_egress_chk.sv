// Assertions for the DL egress.
module cm_dl_egress_chk
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT  = 64,
    localparam int unsigned N_PORT = N_ANT / PORT_ANT
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [N_PORT-1:0]             m_dl_tvalid,
    input logic [N_PORT-1:0]             m_dl_tready,
    input logic [N_PORT-1:0][BEAT_W-1:0] m_dl_tdata,
    input logic [N_PORT-1:0][ TAG_W-1:0] m_dl_tuser,
    input logic [N_PORT-1:0]             m_dl_tlast,
    input logic [N_PORT-1:0]             port_active,
    input logic                          load
);

  // AXI4-STREAM MANAGERS
  for (genvar port = 0; port < N_PORT; port++) begin : g_port
    a_tvalid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_dl_tvalid[port] && !m_dl_tready[port] |=> m_dl_tvalid[port]);

    a_payload_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_dl_tvalid[port] && !m_dl_tready[port] |=> $stable(
        m_dl_tdata[port]
    ) && $stable(
        m_dl_tuser[port]
    ) && $stable(
        m_dl_tlast[port]
    ));

    a_tvalid_rises_on_load :
    assert property (@(posedge clk) disable iff (!rst_n)
      !m_dl_tvalid[port] && !load |=> !m_dl_tvalid[port]);

    a_payload_known :
    assert property (@(posedge clk) disable iff (!rst_n) m_dl_tvalid[port] |-> !$isunknown(
        {m_dl_tuser[port], m_dl_tlast[port]}
    ));
  end

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_dl_tvalid));

  // The active ports present one vector together, the others nothing
  a_ports_together :
  assert property (@(posedge clk) disable iff (!rst_n) load |=> m_dl_tvalid == $past(port_active));

  a_load_waits_for_ports :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> (m_dl_tvalid & ~m_dl_tready) == '0);

endmodule

bind cm_dl_egress cm_dl_egress_chk #(.N_ANT(N_ANT)) u_cm_dl_egress_chk (.*);
