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

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [BEAM_W-1:0]  data;
    cm_tag_t            tag;
    logic               last;
    logic [STAMP_W-1:0] due;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // CYCLE COUNTER
  // ---------------------------------------------------------------------------
  // Runs in step with the ingress counter, both cleared by hardware reset.
  // The look-ahead copy lets a beat be loaded in the cycle before it is due.
  logic [STAMP_W-1:0] cycle_next;
  logic               soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_next    <= STAMP_W'(1);
      soft_reset_s1 <= 1'b0;
    end else begin
      cycle_next    <= cycle_next + 1'b1;
      soft_reset_s1 <= ctl_all_soft_reset;
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic   beat_valid_s1;
  entry_t beat_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= mac_egr_beam_valid && !ctl_all_soft_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_egr_beam_valid) begin
      beat_s1.data <= mac_egr_beam_data;
      beat_s1.tag  <= mac_egr_beam_desc.tag;
      beat_s1.last <= mac_egr_beam_desc.last;
      beat_s1.due  <= mac_egr_beam_desc.arrival + STAMP_W'(L_UL);
    end
  end

  // ---------------------------------------------------------------------------
  // PLAYOUT BUFFER
  // ---------------------------------------------------------------------------
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] read_ptr;
  logic   [COUNT_W-1:0] count;  // written and not yet fetched
  logic                 write;
  logic                 drop;
  logic                 fetch;
  logic                 head_fetched;
  logic                 head_due;
  logic                 load;
  logic   [STAMP_W-1:0] due_distance;
  entry_t               head;

  assign write = beat_valid_s1 && count != COUNT_W'(DEPTH) && !ctl_all_soft_reset;
  assign drop = beat_valid_s1 && count == COUNT_W'(DEPTH) && !ctl_all_soft_reset;

  // Due when the next cycle is at or past the due cycle, wrap safe
  assign due_distance = cycle_next - head.due;
  assign head_due = !due_distance[STAMP_W-1];

  assign load = head_fetched && head_due && (!m_beam_tvalid || m_beam_tready) && !ctl_all_soft_reset;
  assign fetch = count != '0 && (!head_fetched || load) && !ctl_all_soft_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      count        <= '0;
      head_fetched <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      count        <= '0;
      head_fetched <= 1'b0;
    end else begin
      if (write) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      if (write != fetch) count <= write ? count + 1'b1 : count - 1'b1;
      if (fetch) head_fetched <= 1'b1;
      else if (load) head_fetched <= 1'b0;
    end
  end

  // The RAM output register holds the fetched head until it is loaded
  cm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .re   (fetch),
      .raddr(read_ptr),
      .rdata(head),
      .we   (write),
      .waddr(write_ptr),
      .wdata(beat_s1)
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
      m_beam_tdata <= head.data;
      m_beam_tuser <= head.tag;
      m_beam_tlast <= head.last;
    end
  end

  // ---------------------------------------------------------------------------
  // ALARM AND QUIET
  // ---------------------------------------------------------------------------
  logic drop_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_s2 <= 1'b0;
    end else begin
      drop_s2 <= drop;
    end
  end

  always_comb begin
    egr_ctl_alarm             = '0;
    egr_ctl_alarm.egress_drop = drop_s2;
  end

  assign egr_ctl_quiet = ctl_all_soft_reset && soft_reset_s1 && !m_beam_tvalid;

endmodule
