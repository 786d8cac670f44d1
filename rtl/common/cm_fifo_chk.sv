// Assertions for cm_fifo, bound into every instance.
module cm_fifo_chk #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [  DEPTH-1:0] write_ptr,
    input logic [  DEPTH-1:0] read_ptr
);

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count == '0 || count == COUNT_W'(DEPTH)) |-> write_ptr == read_ptr);

  a_pointers_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(write_ptr) && $onehot(read_ptr));

  // OVERFLOW AND UNDERFLOW
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !in_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + COUNT_W'($past(
      in_valid && in_ready
  )) - COUNT_W'($past(
      out_valid && out_ready
  )));

  // INTERFACE
  a_no_unknown_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({flush, in_valid, out_ready}));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

endmodule

bind cm_fifo cm_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_cm_fifo_chk (.*);
