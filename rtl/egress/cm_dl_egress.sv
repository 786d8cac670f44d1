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

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [N_PORT-1:0][BEAT_W-1:0] data;
    cm_tag_t                       tag;
    logic                          last;
    logic [STAMP_W-1:0]            due;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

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
  // CYCLE COUNTER AND PORT ENABLES
  // ---------------------------------------------------------------------------
  // Runs in step with the ingress counters. The look-ahead copy lets a
  // vector be loaded in the cycle before it is due.
  logic [STAMP_W-1:0] cycle_next;
  logic               soft_reset_s1;
  logic [ N_PORT-1:0] port_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_next    <= STAMP_W'(1);
      soft_reset_s1 <= 1'b0;
    end else begin
      cycle_next    <= cycle_next + 1'b1;
      soft_reset_s1 <= ctl_all_soft_reset;
    end
  end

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
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic   vector_valid_s1;
  entry_t vector_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_valid_s1 <= 1'b0;
    end else begin
      vector_valid_s1 <= mac_egr_dl_valid && !ctl_all_soft_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_egr_dl_valid) begin
      vector_s1.data <= mac_egr_dl_data;
      vector_s1.tag  <= mac_egr_dl_desc.tag;
      vector_s1.last <= mac_egr_dl_desc.last;
      vector_s1.due  <= mac_egr_dl_desc.arrival + STAMP_W'(L_DL);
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
  logic                 ports_free;
  logic                 load;
  logic   [STAMP_W-1:0] due_distance;
  entry_t               head;

  assign write = vector_valid_s1 && count != COUNT_W'(DEPTH) && !ctl_all_soft_reset;
  assign drop = vector_valid_s1 && count == COUNT_W'(DEPTH) && !ctl_all_soft_reset;

  // Due when the next cycle is at or past the due cycle, wrap safe
  assign due_distance = cycle_next - head.due;
  assign head_due = !due_distance[STAMP_W-1];

  // Every port that still holds a beat must hand it over in this cycle
  assign ports_free = &(~m_dl_tvalid | m_dl_tready);

  assign load = head_fetched && head_due && ports_free && !ctl_all_soft_reset;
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
      .wdata(vector_s1)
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
        m_dl_tdata[port] <= head.data[port];
        m_dl_tuser[port] <= head.tag;
        m_dl_tlast[port] <= head.last;
      end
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
    egr_ctl_dl_alarm                = '0;
    egr_ctl_dl_alarm.dl_egress_drop = drop_s2;
  end

  assign egr_ctl_dl_quiet = ctl_all_soft_reset && soft_reset_s1 && m_dl_tvalid == '0;

endmodule
