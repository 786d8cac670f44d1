// Flop FIFO with valid/ready on both sides.
module cm_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,      // drops every entry, takes priority
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // Packed storage keeps synthesis from inferring a memory for wide entries
  logic [  DEPTH-1:0][WIDTH-1:0] storage;
  logic [COUNT_W-1:0]            count;
  logic [  DEPTH-1:0]            write_ptr;  // one-hot
  logic [  DEPTH-1:0]            read_ptr;  // one-hot
  logic                          push;
  logic                          pop;

  // The pointers are one-hot rings of DEPTH bits, so no depth can index past the last entry.
  function automatic logic [DEPTH-1:0] advance(input logic [DEPTH-1:0] ptr);
    return (ptr << 1) | (ptr >> (DEPTH - 1));
  endfunction

  assign in_ready  = (count != COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready && !flush;
  assign pop       = out_valid && out_ready && !flush;

  // READ MUX
  always_comb begin
    out_data = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      out_data |= storage[entry] & {WIDTH{read_ptr[entry]}};
    end
  end

  // STORAGE
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && write_ptr[entry]) storage[entry] <= in_data;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= DEPTH'(1);
      read_ptr  <= DEPTH'(1);
      count     <= '0;
    end else if (flush) begin
      write_ptr <= DEPTH'(1);
      read_ptr  <= DEPTH'(1);
      count     <= '0;
    end else begin
      if (push) write_ptr <= advance(write_ptr);
      if (pop) read_ptr <= advance(read_ptr);
      if (push != pop) count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

endmodule
