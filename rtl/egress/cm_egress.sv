// UL egress: playout buffer that presents every beam beat at its arrival stamp plus L_UL.
module cm_egress
  import cm_pkg::*;
#(
    parameter int unsigned N_BEAM = 16,
    parameter int unsigned L_UL = 112,  // port 0 beat to beam beat, in cycles
    parameter int unsigned DEPTH = 128,
    localparam int unsigned BEAM_W = N_BEAM * CPX_W
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_enable,
    input logic ctl_all_soft_reset,

    // MAC array
    input logic                                 mac_egr_beam_valid,
    input cm_vec_desc_t                         mac_egr_beam_desc,
    input logic         [N_BEAM-1:0][CPX_W-1:0] mac_egr_beam_data,

    // Beam port
    output logic              m_beam_tvalid,
    input  logic              m_beam_tready,
    output logic [BEAM_W-1:0] m_beam_tdata,
    output logic [ TAG_W-1:0] m_beam_tuser,
    output logic              m_beam_tlast,

    // Control
    output cm_alarm_t egr_ctl_alarm,
    output logic      egr_ctl_quiet
);

  logic                 load;
  logic    [BEAM_W-1:0] head_data;
  cm_tag_t              head_tag;
  logic                 head_last;
  logic                 drop_s2;
  logic                 buffer_quiet;

  // ---------------------------------------------------------------------------
  // PLAYOUT BUFFER
  // ---------------------------------------------------------------------------
  cm_playout_buffer #(
      .WIDTH    (BEAM_W),
      .LATENCY  (L_UL),
      .DEPTH    (DEPTH),
      .LATE_DROP(1'b0)
  ) u_playout (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .in_valid          (mac_egr_beam_valid),
      .in_data           (mac_egr_beam_data),
      .in_tag            (mac_egr_beam_desc.tag),
      .in_last           (mac_egr_beam_desc.last),
      .in_arrival        (mac_egr_beam_desc.arrival),
      .out_free          (!m_beam_tvalid || m_beam_tready),
      .out_load          (load),
      .out_data          (head_data),
      .out_tag           (head_tag),
      .out_last          (head_last),
      .drop_s2           (drop_s2),
      .quiet             (buffer_quiet)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_beam_tvalid <= 1'b0;
    end else if (load) begin
      m_beam_tvalid <= 1'b1;
    end else if (m_beam_tready) begin
      m_beam_tvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      m_beam_tdata <= head_data;
      m_beam_tuser <= head_tag;
      m_beam_tlast <= head_last;
    end
  end

  // ---------------------------------------------------------------------------
  // ALARM AND QUIET
  // ---------------------------------------------------------------------------
  always_comb begin
    egr_ctl_alarm             = '0;
    egr_ctl_alarm.egress_drop = drop_s2;
  end

  assign egr_ctl_quiet = buffer_quiet && !m_beam_tvalid;

endmodule
