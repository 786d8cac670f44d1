// Playout buffer shared by the UL and DL egress: holds each vector until its arrival stamp plus LATENCY.
module cm_playout_buffer
  import cm_pkg::*;
#(
    parameter int unsigned WIDTH     = 512,
    parameter int unsigned LATENCY   = 112,  // arrival stamp to presentation, in cycles
    parameter int unsigned DEPTH     = 128,
    parameter bit          LATE_DROP = 1'b0  // drop a vector too late for its due cycle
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
  localparam int unsigned DUE_W = $clog2(DEPTH + 2);  // written and not yet loaded, head included
  // The earliest load is 2 cycles after the write, so an on-time vector arrives at least 4 cycles early
  localparam int unsigned AGE_MAX = LATENCY - 4;
  localparam int unsigned LINE_W = AGE_MAX + 1;
  localparam int unsigned POS_W = $clog2(LINE_W);

  typedef struct packed {
    logic [WIDTH-1:0] data;
    cm_tag_t          tag;
    logic             last;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // CYCLE COUNTER
  // ---------------------------------------------------------------------------
  // Runs in step with the ingress counters, all cleared by hardware reset
  logic [STAMP_W-1:0] cycle_now;
  logic               soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_now     <= '0;
      soft_reset_s1 <= 1'b0;
    end else begin
      cycle_now     <= cycle_now + 1'b1;
      soft_reset_s1 <= ctl_all_soft_reset;
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic                 entry_valid_s1;
  entry_t               entry_s1;
  logic   [STAMP_W-1:0] age;  // arrival cycle minus stamp, modulo 2^16
  logic                 on_time_s1;
  logic   [  POS_W-1:0] position_s1;

  assign age = cycle_now - in_arrival;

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
      on_time_s1    <= age <= STAMP_W'(AGE_MAX);
      position_s1   <= POS_W'(AGE_MAX) - age[POS_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // DUE POINTER
  // ---------------------------------------------------------------------------
  // Due-ness is judged once, on arrival. Bit k of the due line is the pass of
  // the due pointer k cycles from now, one cycle ahead of the load for the due
  // cycle. A passed vector stays due, so no cycle numbers are compared later.
  // Each bit goes at least one above the last bit in the line, so a vector
  // never passes before the one written ahead of it. A late vector goes there
  // too, and a stale vector whose age wrapped into the on-time range cannot
  // make the vectors ahead of it due early.
  logic [ POS_W-1:0] tail;  // highest bit of the due line
  logic              tail_valid;  // due line not empty
  logic [ POS_W-1:0] floor_position;
  logic [ POS_W-1:0] natural_position;
  logic [ POS_W-1:0] insert_position;
  logic [LINE_W-1:0] line_insert;
  logic [LINE_W-1:0] due_line;
  logic [ DUE_W-1:0] due_count;  // passed and not yet loaded
  logic              line_pass;
  logic              write;
  logic              drop;
  logic              full;
  logic              keep;
  logic              load;

  assign floor_position   = tail_valid ? tail : '0;
  assign natural_position = on_time_s1 ? position_s1 : '0;
  assign insert_position  = (natural_position > floor_position) ? natural_position : floor_position;
  assign line_insert      = write ? LINE_W'(1) << insert_position : '0;
  assign line_pass        = due_line[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_line   <= '0;
      due_count  <= '0;
      tail       <= '0;
      tail_valid <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      due_line   <= '0;
      due_count  <= '0;
      tail       <= '0;
      tail_valid <= 1'b0;
    end else begin
      due_line <= (due_line >> 1) | line_insert;
      if (line_pass || load) begin
        due_count <= due_count + DUE_W'(line_pass) - DUE_W'(load);
      end
      if (write) begin
        tail       <= insert_position;
        tail_valid <= 1'b1;
      end else if (tail_valid) begin
        tail       <= tail - 1'b1;
        tail_valid <= tail != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PLAYOUT RAM
  // ---------------------------------------------------------------------------
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] read_ptr;
  logic   [COUNT_W-1:0] count;  // written and not yet fetched
  logic                 fetch;
  logic                 head_fetched;
  entry_t               head;

  assign full  = count == COUNT_W'(DEPTH);
  assign keep  = on_time_s1 || !LATE_DROP;
  assign write = entry_valid_s1 && !full && keep && !ctl_all_soft_reset;
  assign drop  = entry_valid_s1 && (full || !keep) && !ctl_all_soft_reset;

  // The oldest vector is due whenever any vector is
  assign load  = head_fetched && due_count != '0 && out_free && !ctl_all_soft_reset;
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
