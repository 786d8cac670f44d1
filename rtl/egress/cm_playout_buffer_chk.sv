// Assertions for the playout buffer of both egress units.
module cm_playout_buffer_chk
  import cm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ctl_all_soft_reset,
    input logic               in_valid,
    input logic               entry_valid_s1,
    input logic [COUNT_W-1:0] count,
    input logic               write,
    input logic               fetch,
    input logic               load,
    input logic               head_fetched
);

  // Vectors accepted from the array and not yet presented
  logic [COUNT_W:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else if (ctl_all_soft_reset) held <= '0;
    else held <= held + (COUNT_W + 1)'(write) - (COUNT_W + 1)'(load);
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) write |-> $past(in_valid) && entry_valid_s1);

  // Nothing is presented that did not arrive
  a_load_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> held != '0);

  a_held_matches :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    32'(held) == 32'(count) + 32'(head_fetched));

  a_nothing_loaded_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |-> !load && !write);

endmodule

bind cm_playout_buffer cm_playout_buffer_chk #(.DEPTH(DEPTH)) u_cm_playout_buffer_chk (.*);
