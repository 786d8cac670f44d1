// Assertions for the UL egress.
module cm_egress_chk
  import cm_pkg::*;
#(
    parameter  int unsigned N_BEAM = 16,
    localparam int unsigned BEAM_W = N_BEAM * CPX_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              m_beam_tvalid,
    input logic              m_beam_tready,
    input logic [BEAM_W-1:0] m_beam_tdata,
    input logic [ TAG_W-1:0] m_beam_tuser,
    input logic              m_beam_tlast,
    input logic              load,
    input logic              ctl_all_enable
);

  // AXI4-STREAM MANAGER
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_beam_tvalid && !m_beam_tready |=> m_beam_tvalid);

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_beam_tvalid && !m_beam_tready |=> $stable(
      m_beam_tdata
  ) && $stable(
      m_beam_tuser
  ) && $stable(
      m_beam_tlast
  ));

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_beam_tvalid));

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_beam_tvalid |-> !$isunknown(
      {m_beam_tuser, m_beam_tlast}
  ));

  a_tvalid_rises_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) !m_beam_tvalid && !load |=> !m_beam_tvalid);

  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctl_all_enable));

endmodule

bind cm_egress cm_egress_chk #(.N_BEAM(N_BEAM)) u_cm_egress_chk (.*);
