// Playout buffer shared by the UL and DL egress: holds each vector until its arrival stamp plus LATENCY.
module cm_playout_buffer
  import cm_pkg::*;
#(
    parameter int unsigned WIDTH   = 512,
    parameter int unsigned LATENCY = 112,  // arrival stamp to presentation, in cycles
    parameter int unsigned DEPTH   = 128
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_all_soft_reset,

    // From the MAC array
    input logic                  in_valid,
    input logic    [  WIDTH-1:0] in_data,
    input cm_tag_t               in_tag,
    input logic                  in_last,
    input logic    [STAMP_W-1:0] in_arrival,

    // To the output registers
    input logic out_free,  // every output register is empty or handed over in this cycle
    output logic out_load,
    output logic [WIDTH-1:0] out_data,
    output cm_tag_t out_tag,
    output logic out_last,

    output logic drop_s2,
    output logic quiet     // soft reset seen and the buffer empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [WIDTH-1:0]   data;
    cm_tag_t            tag;
    logic               last;
    logic [STAMP_W-1:0] due;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // CYCLE COUNTER
  // ---------------------------------------------------------------------------
  // Runs in step with the ingress counters, all cleared by hardware reset.
  // The look-ahead copy lets a vector be loaded in the cycle before it is due.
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
  logic   entry_valid_s1;
  entry_t entry_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_s1 <= 1'b0;
    end else begin
      entry_valid_s1 <= in_valid && !ctl_all_soft_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      entry_s1.data <= in_data;
      entry_s1.tag  <= in_tag;
      entry_s1.last <= in_last;
      entry_s1.due  <= in_arrival + STAMP_W'(LATENCY);
    end
  end

  // ---------------------------------------------------------------------------
  // PLAYOUT RAM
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

  assign write = entry_valid_s1 && count != COUNT_W'(DEPTH) && !ctl_all_soft_reset;
  assign drop = entry_valid_s1 && count == COUNT_W'(DEPTH) && !ctl_all_soft_reset;

  // Due when the next cycle is at or past the due cycle, wrap safe
  assign due_distance = cycle_next - head.due;
  assign head_due = !due_distance[STAMP_W-1];

  assign load = head_fetched && head_due && out_free && !ctl_all_soft_reset;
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
      .wdata(entry_s1)
  );

  assign out_load = load;
  assign out_data = head.data;
  assign out_tag  = head.tag;
  assign out_last = head.last;

  // ---------------------------------------------------------------------------
  // DROP AND QUIET
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_s2 <= 1'b0;
    end else begin
      drop_s2 <= drop;
    end
  end

  assign quiet = ctl_all_soft_reset && soft_reset_s1;

endmodule
