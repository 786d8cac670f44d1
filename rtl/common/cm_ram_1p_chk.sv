// Assertions for cm_ram_1p, bound into every instance.
module cm_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  a_access_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

  a_address_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

endmodule

bind cm_ram_1p cm_ram_1p_chk #(.DEPTH(DEPTH)) u_cm_ram_1p_chk (.*);
