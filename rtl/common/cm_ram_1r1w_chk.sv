// Assertions for cm_ram_1r1w, bound into every instance.
module cm_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic              we,
    input logic [ADDR_W-1:0] waddr
);

  a_read_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr) && 32'(raddr) < DEPTH);

  a_write_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr) && 32'(waddr) < DEPTH);

endmodule

bind cm_ram_1r1w cm_ram_1r1w_chk #(.DEPTH(DEPTH)) u_cm_ram_1r1w_chk (.*);
