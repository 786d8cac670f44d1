// DL egress: playout buffer that presents every antenna vector on the four DL ports at its arrival plus L_DL.
module cm_dl_egress
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned N_PORT = N_ANT / PORT_ANT
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ctl_all_soft_reset,
    input cm_static_cfg_t ctl_all_static,

    // MAC array
    input logic                                mac_egr_dl_valid,
    input cm_vec_desc_t                        mac_egr_dl_desc,
    input logic         [N_ANT-1:0][CPX_W-1:0] mac_egr_dl_data,

    // DL antenna ports
    output logic [N_PORT-1:0]             m_dl_tvalid,
    input  logic [N_PORT-1:0]             m_dl_tready,
    output logic [N_PORT-1:0][BEAT_W-1:0] m_dl_tdata,
    output logic [N_PORT-1:0][ TAG_W-1:0] m_dl_tuser,
    output logic [N_PORT-1:0]             m_dl_tlast,

    // Control
    output cm_alarm_t egr_ctl_dl_alarm,
    output logic      egr_ctl_dl_quiet
);

  logic unused_input;

  assign unused_input = ^{
      mac_egr_dl_desc.sym_type,
      mac_egr_dl_desc.abs_slot,
      ctl_all_static.n_prb,
      ctl_all_static.scs30,
      ctl_all_static.dl_advance,
      ctl_all_static.pulse_offset
  };

  // ---------------------------------------------------------------------------
  // PORT ENABLES
  // ---------------------------------------------------------------------------
  logic [N_PORT-1:0] port_active;

  // Ports 2 and 3 present nothing in 32-antenna runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < N_PORT; port++) begin
        port_active[port] <= (N_PORT < 4) || (port < 2);
      end
    end else begin
      for (int unsigned port = 0; port < N_PORT; port++) begin
        port_active[port] <= (N_PORT < 4) || ctl_all_static.ant64 || (port < 2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PLAYOUT BUFFER
  // ---------------------------------------------------------------------------
  logic                             load;
  logic    [N_PORT-1:0][BEAT_W-1:0] head_data;
  cm_tag_t                          head_tag;
  logic                             head_last;
  logic                             ports_free;
  logic                             drop_s2;
  logic                             buffer_quiet;

  // Every port that still holds a beat must hand it over in this cycle
  assign ports_free = &(~m_dl_tvalid | m_dl_tready);

  cm_playout_buffer #(
      .WIDTH    (N_PORT * BEAT_W),
      .LATENCY  (L_DL),
      .DEPTH    (DEPTH),
      .LATE_DROP(1'b1)
  ) u_playout (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .in_valid          (mac_egr_dl_valid),
      .in_data           (mac_egr_dl_data),
      .in_tag            (mac_egr_dl_desc.tag),
      .in_last           (mac_egr_dl_desc.last),
      .in_arrival        (mac_egr_dl_desc.arrival),
      .out_free          (ports_free),
      .out_load          (load),
      .out_data          (head_data),
      .out_tag           (head_tag),
      .out_last          (head_last),
      .drop_s2           (drop_s2),
      .quiet             (buffer_quiet)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTERS
  // ---------------------------------------------------------------------------
  // A port keeps its beat until it is taken, through a soft reset as well
  for (genvar port = 0; port < N_PORT; port++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        m_dl_tvalid[port] <= 1'b0;
      end else if (load) begin
        m_dl_tvalid[port] <= port_active[port];
      end else if (m_dl_tready[port]) begin
        m_dl_tvalid[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load && port_active[port]) begin
        m_dl_tdata[port] <= head_data[port];
        m_dl_tuser[port] <= head_tag;
        m_dl_tlast[port] <= head_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALARM AND QUIET
  // ---------------------------------------------------------------------------
  always_comb begin
    egr_ctl_dl_alarm                = '0;
    egr_ctl_dl_alarm.dl_egress_drop = drop_s2;
  end

  assign egr_ctl_dl_quiet = buffer_quiet && m_dl_tvalid == '0;

endmodule
