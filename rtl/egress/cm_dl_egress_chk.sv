// Assertions for the DL egress.
module cm_dl_egress_chk
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT   = 64,
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned N_PORT  = N_ANT / PORT_ANT,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctl_all_soft_reset,
    input logic                           mac_egr_dl_valid,
    input logic [ N_PORT-1:0]             m_dl_tvalid,
    input logic [ N_PORT-1:0]             m_dl_tready,
    input logic [ N_PORT-1:0][BEAT_W-1:0] m_dl_tdata,
    input logic [ N_PORT-1:0][ TAG_W-1:0] m_dl_tuser,
    input logic [ N_PORT-1:0]             m_dl_tlast,
    input logic [ N_PORT-1:0]             port_active,
    input logic                           vector_valid_s1,
    input logic [COUNT_W-1:0]             count,
    input logic                           write,
    input logic                           fetch,
    input logic                           load,
    input logic                           head_fetched
);

  // Vectors accepted from the array and not yet presented
  logic [COUNT_W:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else if (ctl_all_soft_reset) held <= '0;
    else held <= held + (COUNT_W + 1)'(write) - (COUNT_W + 1)'(load);
  end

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

  // BUFFER
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_fetch_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> count != '0);

  a_load_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> head_fetched);

  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> count != COUNT_W'(DEPTH));

  a_write_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> $past(
      mac_egr_dl_valid
  ) && vector_valid_s1);

  // Nothing is presented that did not arrive
  a_load_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> held != '0);

  a_held_matches :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    32'(held) == 32'(count) + 32'(head_fetched));

  a_nothing_loaded_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |-> !load && !write);

endmodule

bind cm_dl_egress cm_dl_egress_chk #(
    .N_ANT(N_ANT),
    .DEPTH(DEPTH)
) u_cm_dl_egress_chk (.*);
